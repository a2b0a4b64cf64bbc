# liberty time unit is 1 ps
set clk_period 3000
set input_max [expr {0.2 * $clk_period}]
set input_min 50
set output_max [expr {0.2 * $clk_period}]
set output_min 0

# clock latency of the neighbouring units
# Every unit has its own clock tree, so a neighbouring flop sees its clock anywhere between
# the earliest flop of shm_age (61.8 ps) and the sketch flop of the shm_sketch hold path
# (587 ps) after clock tree synthesis. Source latency is used because the flow propagates
# every clock after the tree is built and would drop a network latency.
set latency_early 61.8
set latency_late 587

# clocks
# The key and hash units have no clock port. They are timed port to port against a
# virtual clock of the same period.
if {[llength [get_ports -quiet i_clk]] > 0} {
  create_clock -name core_clk -period $clk_period [get_ports i_clk]
  create_clock -name io_clk -period $clk_period
  set_clock_latency -source -early $latency_early [get_clocks io_clk]
  set_clock_latency -source -late $latency_late [get_clocks io_clk]
  set boundary_clk io_clk
  set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
} else {
  create_clock -name core_clk -period $clk_period
  set boundary_clk core_clk
  set inputs [all_inputs]
}

# inputs, reset included
set_input_delay -max $input_max -clock $boundary_clk $inputs
set_input_delay -min $input_min -clock $boundary_clk $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# outputs
set_output_delay -max $output_max -clock $boundary_clk [all_outputs]
set_output_delay -min $output_min -clock $boundary_clk [all_outputs]
