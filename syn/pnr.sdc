# liberty time unit is 1 ps
set clk_period 3000
set io_max [expr {0.2 * $clk_period}]
set input_min 50
set output_min 0

# skew between this unit's tree and a neighbour's
set unit_skew 50

# clock jitter and on-chip variation, on every path
set setup_uncertainty 50
set hold_uncertainty 20

source $::env(SHM_PNR_BUDGETS)

# clocks
# A unit with a clock port refers every port delay to one of its own register clock pins, so
# the boundary follows the unit's tree at every stage. The skew to a neighbour's tree touches
# only the paths through a port, so it is added to each maximum delay and taken from each
# minimum delay rather than set as uncertainty.
# The key and hash units have no clock port. They are timed port to port against a virtual
# clock of the same period.
if {[llength [get_ports -quiet i_clk]] > 0} {
  create_clock -name core_clk -period $clk_period [get_ports i_clk]
  set clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
  set skew $unit_skew
  set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
} else {
  create_clock -name core_clk -period $clk_period
  set reference {}
  set skew 0
  set inputs [all_inputs]
}
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clk]

# inputs, reset included
set_input_delay -max [expr {$io_max + $skew}] -clock core_clk {*}$reference $inputs
set_input_delay -min [expr {$input_min - $skew}] -clock core_clk {*}$reference $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# outputs
set_output_delay -max [expr {$io_max + $skew}] -clock core_clk {*}$reference [all_outputs]
set_output_delay -min [expr {$output_min - $skew}] -clock core_clk {*}$reference [all_outputs]

# budgets of the paths that cross units within one cycle
# A unit laid out under an alias takes the budgets of its alias.
foreach {direction port budget} [shm_port_budgets $::env(SHM_BLOCK) $::env(DESIGN_NICKNAME)] {
  if {[llength [get_ports -quiet $port]] == 0} {
    error "budget port $port not found in $::env(DESIGN_NICKNAME)"
  }
  if {$direction eq "in"} {
    set_input_delay -max [expr {$budget + $skew}] -clock core_clk {*}$reference [get_ports $port]
  } else {
    set_output_delay -max [expr {$budget + $skew}] -clock core_clk {*}$reference [get_ports $port]
  }
}
