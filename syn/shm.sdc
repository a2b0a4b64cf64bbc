# liberty time unit is 1 ps
set clock_period 3000
set io_delay [expr {0.2 * $clock_period}]

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# clock jitter and on-chip variation
set_clock_uncertainty -setup 50 [get_clocks core_clk]

# data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay $io_delay -clock core_clk $data_inputs
set_output_delay $io_delay -clock core_clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The reset is left untimed because it is one unbuffered net to every
# flop until placement inserts its tree. It is timed after placement.
set_false_path -from [get_ports i_rst_n]
