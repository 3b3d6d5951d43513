# Timing constraints for cal_flagship and cal_reduced on ASAP7 (ps, fF)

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
set input_max [expr {0.30 * $clock_period}]
set input_min 50
set output_max [expr {0.30 * $clock_period}]
set output_min 20

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n test_mode}]]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# The reset tree is not buffered until placement, so we time the data pins only
set_false_path -from [get_ports rst_n]

# Scan mode is entered with the clock stopped and held for the whole test, so we time mission mode
set_case_analysis 0 [get_ports test_mode]
