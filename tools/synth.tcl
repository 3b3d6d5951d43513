# Synthesis and timing of one build or unit for make synth and make pnr, given as pairs of words
# (name value)

set options [dict create lefs {} dont_use {} threads 1 parameters {} stages {} {*}$argv]
foreach key {top files sdc out libs} {
  if {![dict exists $options $key]} {
    error "synth.tcl: no value for $key"
  }
}
set top [dict get $options top]
set out [dict get $options out]
file mkdir $out

# Sources of the file list, one path a line, and its include folders (+incdir+DIR)
proc read_file_list {path} {
  set sources {}
  set includes {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [lrange [split $line +] 2 end] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
      continue
    }
    lappend sources $line
  }
  close $channel
  return [list $sources $includes]
}

# Libraries
foreach lib [dict get $options libs] {
  read_liberty $lib
}
if {[llength [dict get $options lefs]] > 0} {
  read_lef [dict get $options lefs]
}
if {[llength [dict get $options dont_use]] > 0} {
  set_dont_use [dict get $options dont_use]
}
set_thread_count [dict get $options threads]

# Design
#
# The two defines swap the RAM wrappers over to the platform macros and the clock-gate wrapper over
# to the library's integrated clock gate. Registers keep the polarity of the RTL so the netlist can
# be checked register by register against it.
set_design_rules -same_polarity
set_reset_inputs rst_n
foreach parameter [dict get $options parameters] {
  read_rtl -parameter $parameter
}
lassign [read_file_list [dict get $options files]] sources includes
foreach dir $includes {
  read_rtl -include $dir
}
read_rtl -top $top -define CAL_ASAP7_MACROS -define CAL_ASAP7_CELLS -ignore_assertions $sources
read_sdc [dict get $options sdc]

# A unit built for the layout keeps its stages, which guide the equivalence check
if {[dict get $options stages] ne ""} {
  synthesize -stages [dict get $options stages]
} else {
  synthesize
}

write_netlist $out/$top.v

# Reports
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 500 -format end > $out/endpoints.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_check_types -violators > $out/design_rules.txt
report_self_check > $out/self_check.txt
set proof [report_self_check]

# Slack of the layout estimate, from the first path of its report
set estimate_slack none
set channel [open $out/estimate.txt r]
regexp {slack (-?[0-9.]+)} [read $channel] -> estimate_slack
close $channel

# Counts and area
#
# Logic cells lose their hierarchy in the flat netlist, so only flops and macros are counted
# by unit.
set cells [get_cells *]
set macros [get_cells -filter "is_macro == true" *]
set flops [get_cells -filter "is_macro == false" [all_registers -cells -edge_triggered]]
set latches [all_registers -cells -level_sensitive]
set clock_gates [get_cells -filter "ref_name =~ ICG*" *]

set cell_area 0.0
set macro_area 0.0
foreach cell $cells {
  if {[get_property $cell is_macro]} {
    set macro_area [expr {$macro_area + [get_property $cell area]}]
  } else {
    set cell_area [expr {$cell_area + [get_property $cell area]}]
  }
}

set unit_flops [dict create]
set unit_macros [dict create]
foreach {kind list} [list flops $flops macros $macros] {
  foreach cell $list {
    set unit [join [lrange [split [get_full_name $cell] .] 0 1] .]
    foreach key {unit_flops unit_macros} {
      if {![dict exists [set $key] $unit]} {
        dict set $key $unit 0
      }
    }
    dict incr unit_$kind $unit
  }
}

set channel [open $out/units.txt w]
puts $channel [format "%-24s %8s %8s" unit flops macros]
foreach unit [lsort [dict keys $unit_flops]] {
  puts $channel [format "%-24s %8d %8d" $unit [dict get $unit_flops $unit] \
    [dict get $unit_macros $unit]]
}
close $channel

# Paths between units
#
# A unit is an instance of cal_top in the planner builds and of the top itself in the decoder, and
# each clock gate counts as one. For every unit we report the worst path that starts in it and ends
# in another, with ideal clocks and estimated wires. The whole-top layouts time these paths again.
set units {}
foreach cell [concat $flops $macros $clock_gates] {
  set parts [split [get_full_name $cell] .]
  if {[lindex $parts 0] eq "u_top"} {
    set parts [lrange $parts 1 end]
  }
  if {[llength $parts] > 1 && [lsearch -exact $units [lindex $parts 0]] < 0} {
    lappend units [lindex $parts 0]
  }
}
set prefix ""
if {[llength [get_cells -quiet "u_top.*"]] > 0} {
  set prefix "u_top."
}

set crossing_slack none
set channel [open $out/crossing.txt w]
puts $channel [format "%-16s %10s  %s" unit slack_ps "worst path to another unit"]
foreach unit [lsort $units] {
  set ends {}
  foreach other $units {
    if {$other ne $unit} {
      set ends [concat $ends [get_cells "$prefix$other.*"]]
    }
  }
  # A unit built alone may hold a single instance with flops, which has no other to reach
  if {[llength $ends] == 0} {
    puts $channel [format "%-16s %10s" $unit none]
    continue
  }
  report_checks -from [get_cells "$prefix$unit.*"] -to $ends -path_count 1 -format end \
    > $out/crossing_path.txt
  set report_channel [open $out/crossing_path.txt r]
  set report [read $report_channel]
  close $report_channel
  if {[regexp {Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $report -> end slack start]} {
    puts $channel [format "%-16s %10.1f  %s to %s" $unit $slack $start $end]
    if {$crossing_slack eq "none" || $slack < $crossing_slack} {
      set crossing_slack $slack
    }
  } elseif {[string match "no path is found*" [string trim $report]]} {
    puts $channel [format "%-16s %10s" $unit none]
  } else {
    error "synth.tcl: unparsed path report of unit $unit"
  }
}
close $channel
file delete $out/crossing_path.txt

# Summary, one name and value a line
set channel [open $out/summary.txt w]
puts $channel "top $top"
puts $channel "period_ps [get_property [get_clocks clk] period]"
if {[worst_slack -max] < 1e29} {
  puts $channel "worst_slack_ps [format %.1f [worst_slack -max]]"
  puts $channel "total_negative_slack_ps [format %.1f [total_negative_slack -max]]"
} else {
  puts $channel "worst_slack_ps none"
  puts $channel "total_negative_slack_ps none"
}
puts $channel "estimate_slack_ps $estimate_slack"
if {$crossing_slack eq "none"} {
  puts $channel "crossing_slack_ps none"
} else {
  puts $channel "crossing_slack_ps [format %.1f $crossing_slack]"
}
puts $channel "cell_area_um2 [format %.1f $cell_area]"
puts $channel "macro_area_um2 [format %.1f $macro_area]"
puts $channel "cells [expr {[llength $cells] - [llength $macros]}]"
puts $channel "flops [llength $flops]"
puts $channel "latches [llength $latches]"
puts $channel "macros [llength $macros]"
puts $channel "clock_gates [llength $clock_gates]"
puts $channel "self_check $proof"
close $channel
