# Timing constraints for cal_flagship, cal_reduced, their units and cal_polar_decoder on ASAP7 (ps, fF)

# Clock, 425 MHz
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# Synthesis builds each path to just meet the clock and trades the rest for area. We hold back
# 100 ps for clock skew and for wires that come out longer in the layout than in its estimate.
set_clock_uncertainty -setup 100 [get_clocks clk]

# Port budget
#
# The neighbouring blocks take 30% of the cycle on each side, which leaves 70% for the logic
# between a port and our first or last flop. The minimum delays stand for the shortest path on the
# other side of a pin (a neighbour flop with no logic in between), so hold is checked at the ports.
# A unit laid out alone gets the same budget, which does not bound a path from one unit to another,
# so such paths are signed off only in the layout of the whole top.
set input_max [expr {0.30 * $clock_period}]
set input_min 50
set output_max [expr {0.30 * $clock_period}]
set output_min 20

# Only the tops have test_mode
set mode_port [get_ports -quiet test_mode]
set reset_port [get_ports rst_n]
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $input_max $timed_inputs
set_input_delay -clock clk -min $input_min $timed_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
set_load 2.0 $data_outputs

# Reset
#
# At a top, rst_n is the asynchronous pin. It clears the synchronizer at once and leaves it through
# two flops, so no path from the pin is timed. A unit laid out alone gets the synchronized reset,
# which fans out to thousands of flops and is buffered only at placement. We therefore leave it
# untimed in synthesis and time its recovery and removal in the layout, where CAL_LAYOUT is set.
if {[llength $mode_port] > 0 || ![info exists ::env(CAL_LAYOUT)]} {
  set_false_path -from $reset_port
}

# Scan mode is entered with the clock stopped and held for the whole test, so we time mission mode
if {[llength $mode_port] > 0} {
  set_case_analysis 0 $mode_port
}
