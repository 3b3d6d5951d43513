# Slack per corner, constraint gaps, limits and routing state of the finished layout

set checks [file join $::env(REPORTS_DIR) layout_checks.txt]
set paths [file join $::env(REPORTS_DIR) failing_paths.txt]
file delete -force $checks $paths

# The flow sources this file within a proc, so the procs below take their files as arguments.
# A query that fails writes "NAME error MESSAGE", which check_layout.py counts as a miss.
proc layout_figure {checks name script} {
  if {[catch {uplevel 1 $script} value]} {
    set value "error [string map {"\n" " "} $value]"
  }
  set channel [open $checks a]
  puts $channel "$name $value"
  close $channel
  return $value
}

# Count of one check_setup test. Its list goes to the failing paths, and a line that is neither a
# count nor a listed object fails the query.
proc constraint_gaps {test paths} {
  set report [file join $::env(REPORTS_DIR) check_setup_$test.txt]
  check_setup -verbose -$test > $report
  set channel [open $report]
  set lines [split [read $channel] "\n"]
  close $channel
  file delete $report

  set count 0
  set listed {}
  foreach line $lines {
    if {$line eq ""} {
      continue
    }
    if {[regexp {^Warning: There (?:is|are) ([0-9]+) } $line -> number]} {
      incr count $number
    } elseif {[regexp {^  (\S.*)$} $line -> object]} {
      lappend listed $object
    } else {
      error "unparsed check_setup line: $line"
    }
  }
  if {[llength $listed] != $count} {
    error "check_setup counts $count but lists [llength $listed]"
  }

  set channel [open $paths a]
  puts $channel "check $test"
  foreach object $listed {
    puts $channel $object
  }
  close $channel
  return $count
}

foreach corner {WC BC} {
  foreach {kind delay} {setup max hold min} {
    layout_figure $checks ${kind}_slack_$corner {format %.1f [worst_slack -$delay -corner $corner]}
    set channel [open $paths a]
    puts $channel "corner $corner $kind"
    close $channel
    report_checks -path_delay $delay -corner $corner -slack_max 0 -group_path_count 200 \
      -endpoint_path_count 1 -format summary >> $paths
  }
}

# Clocks
layout_figure $checks clocks {llength [all_clocks]}
layout_figure $checks clock_period_ps {
  set clock [get_clocks -quiet clk]
  if {$clock eq ""} {
    error "no clock named clk"
  }
  format %.1f [get_property $clock period]
}

# Constraint gaps
#
# check_setup passes over the clock port and ports held by set_case_analysis (test_mode). A false
# path excuses no port: rst_n keeps both delays at the tops like every other input, and a unit
# times its recovery and removal. Pins with only recovery or removal checks are not counted as
# unconstrained endpoints.
foreach {test name} {no_input_delay inputs_without_delay no_output_delay outputs_without_delay
    no_clock unclocked_register_pins unconstrained_endpoints unconstrained_endpoints} {
  layout_figure $checks $name {constraint_gaps $test $paths}
}

# Electrical limits over both corners, and the worst pins of each one that is broken. ASAP7 gives
# no fanout limit, so that count holds only limits set by an SDC.
foreach limit {slew capacitance fanout} {
  set count [layout_figure $checks max_${limit}_violations {sta::max_${limit}_violation_count}]
  if {[string is integer -strict $count] && $count > 0} {
    set channel [open $paths a]
    puts $channel "check max_$limit"
    close $channel
    report_check_types -max_$limit -max_count 20 >> $paths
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
