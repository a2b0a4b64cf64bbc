source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/7_corners.rpt w]

# slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [sta::worst_slack -corner $corner -$delay]
    set total [sta::total_negative_slack -corner $corner -$delay]
    puts $report [format "slack %s %s %.1f %.1f" $corner $check $worst $total]
  }
}

# signal nets with pins but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report

# worst paths per corner
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -format full_clock_expanded \
    > $::env(REPORTS_DIR)/7_${corner}_max.rpt
  report_checks -corner $corner -path_delay min -format full_clock_expanded \
    > $::env(REPORTS_DIR)/7_${corner}_min.rpt
}

# clock latency at the flops
report_clock_latency -digits 1 > $::env(REPORTS_DIR)/7_clock_latency.rpt
