# liberty time unit is 1 ps
set clk_period 3000
set input_max [expr {0.2 * $clk_period}]
set input_min 50
set output_max [expr {0.2 * $clk_period}]
set output_min 0

# clock
# The key and hash units have no clock port. They are timed port to port
# against a virtual clock of the same period.
if {[llength [get_ports -quiet i_clk]] > 0} {
  create_clock -name core_clk -period $clk_period [get_ports i_clk]
  set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
} else {
  create_clock -name core_clk -period $clk_period
  set inputs [all_inputs]
}

# inputs, reset included
set_input_delay -max $input_max -clock core_clk $inputs
set_input_delay -min $input_min -clock core_clk $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# outputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]
