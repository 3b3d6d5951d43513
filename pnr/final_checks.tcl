# Slack per corner, failing paths and routing state of the finished layout

set checks [file join $::env(REPORTS_DIR) layout_checks.txt]
set paths [file join $::env(REPORTS_DIR) failing_paths.txt]
file delete -force $checks $paths

foreach corner {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    set channel [open $checks a]
    puts $channel "${kind}_slack_$corner [format %.1f $slack]"
    close $channel
    set channel [open $paths a]
    puts $channel "corner $corner $kind"
    close $channel
    report_checks -path_delay $delay -corner $corner -slack_max 0 -group_path_count 200 \
      -endpoint_path_count 1 -format summary >> $paths
  }
}

# A signal net with two or more pins and no wire is open
set block [ord::get_db_block]
set routed 0
set open 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr open
  } else {
    incr routed
  }
}

set instances [$block getInsts]
set area 0.0
set cells 0
set macros 0
foreach inst $instances {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match {TAPCELL*} [$master getName]]
      || [string match {DECAP*} [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}

set channel [open $checks a]
puts $channel "routed_nets $routed"
puts $channel "open_nets $open"
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel "cell_area_um2 [format %.1f $area]"
close $channel
