source $::env(SCRIPTS_DIR)/util.tcl

# The final database is timed against the constraint file as it stands, not against the copy
# that the flow wrote, so a budget that changed after the layout is checked as well.
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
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

# clock latency at the flops, and at the pin that the port delays refer to
report_clock_latency -digits 1 > $::env(REPORTS_DIR)/7_clock_latency.rpt
set latency {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend latency [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
if {[llength $latency] > 0} {
  set latency [lsort -real -index 0 $latency]
  set reference [lindex [lsort [lmap entry $latency {lindex $entry 1}]] 0]
  set report [open $::env(REPORTS_DIR)/7_clock_latency.rpt a]
  foreach {label entry} [list min [lindex $latency 0] \
      median [lindex $latency [expr {[llength $latency] / 2}]] max [lindex $latency end]] {
    puts $report [format "%-9s %7.1f %s" $label {*}$entry]
  }
  foreach entry $latency {
    if {[lindex $entry 1] eq $reference} {
      puts $report [format "%-9s %7.1f %s" reference {*}$entry]
    }
  }
  close $report
}
