# platform library warnings
suppress_msg 1212

set lib_dir $::env(SHM_SYN_LIB)
set out_dir $::env(SHM_SYN_OUT)
set top shm_top
if {[info exists ::env(SHM_SYN_TOP)]} {
  set top $::env(SHM_SYN_TOP)
}

# standard cells first, so their picosecond unit holds for the constraints
foreach lib [lsort [glob -directory $lib_dir asap7sc7p5t_*.lib]] {
  read_liberty $lib
}
foreach lib [lsort [glob -directory $lib_dir fake*.lib]] {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc syn/shm.sdc

set time_unit [sta::unit_scale_abbreviation time][sta::unit_suffix time]
if {$time_unit ne "ps"} {
  error "time unit is $time_unit, expected ps"
}

# constraint checks
proc check_text {args} {
  global out_dir
  set file $out_dir/check_setup.txt
  sta::redirect_file_begin $file
  check_setup -verbose {*}$args
  sta::redirect_file_end
  set fh [open $file r]
  set text [string trim [read $fh]]
  close $fh
  return $text
}

set setup_problems [check_text -no_clock -multiple_clock -loops -generated_clocks]

# A flop whose only input is the reset port is left unconstrained by the false path, which is
# expected. Any other unconstrained endpoint fails the run.
set unconstrained {}
foreach line [split [check_text -unconstrained_endpoints] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [regexp {^Warning: There (is|are) [0-9]+ unconstrained endpoints?\.$} $line]} {
    continue
  }
  set pins [get_pins -quiet $line]
  if {[llength $pins] != 1} {
    error "unparsed line from check_setup: $line"
  }
  if {[get_full_name [get_nets -of_objects $pins]] ne "i_rst_n"} {
    lappend unconstrained $line
  }
}

# size
set cell_count 0
set macro_count 0
set area 0.0
foreach inst [get_cells *] {
  set lib_cell [get_property $inst liberty_cell]
  if {$lib_cell eq ""} {
    error "[get_full_name $inst] has no liberty cell"
  }
  incr cell_count
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[string match fake* [get_name $lib_cell]]} {
    incr macro_count
  }
}

# setup
set wns [worst_slack -max]
set tns [total_negative_slack -max]

proc path_rows {args} {
  set rows {}
  foreach path [find_timing_paths -path_delay max -endpoint_path_count 1 -sort_by_slack {*}$args] {
    lappend rows [list [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  return $rows
}

set worst [path_rows -group_path_count 10]

# register to register, apart from the port budgets
set internal [path_rows -group_path_count 1 -from [all_registers -clock_pins] \
  -to [all_registers -data_pins]]

set failing [path_rows -group_path_count 1000000 -slack_max 0]

set fh [open $out_dir/failing.txt w]
foreach row $failing {
  puts $fh [format "%9.1f  %s  %s" {*}$row]
}
close $fh

sta::redirect_file_begin $out_dir/paths.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout cap slew} -digits 1
sta::redirect_file_end

sta::redirect_file_begin $out_dir/hold.txt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -digits 1
sta::redirect_file_end

# summary
set summary [open $out_dir/summary.txt w]
puts $summary [format "%-22s %s" clock "core_clk [get_property [get_clocks core_clk] period] ps"]
puts $summary [format "%-22s %d" cells $cell_count]
puts $summary [format "%-22s %d" macros $macro_count]
puts $summary [format "%-22s %.1f um2" area $area]
puts $summary [format "%-22s %.1f ps" wns [expr {min($wns, 0.0)}]]
puts $summary [format "%-22s %.1f ps" tns $tns]
puts $summary [format "%-22s %.1f ps" worst_slack $wns]
puts $summary [format "%-22s %d" failing_endpoints [llength $failing]]
if {[llength $internal] > 0} {
  puts $summary [format "%-22s %.1f ps  %s  %s" reg_to_reg_slack {*}[lindex $internal 0]]
}
puts $summary ""
puts $summary [format "%9s  %s  %s" slack startpoint endpoint]
foreach row $worst {
  puts $summary [format "%9.1f  %s  %s" {*}$row]
}
close $summary
puts [read [set fh [open $out_dir/summary.txt r]]]
close $fh

if {$setup_problems ne ""} {
  puts $setup_problems
  puts "FAIL: constraint check reports problems"
  exit 1
}
if {[llength $unconstrained] > 0} {
  puts "FAIL: unconstrained endpoints: $unconstrained"
  exit 1
}
if {[llength $worst] == 0} {
  puts "FAIL: no timed path"
  exit 1
}
if {$wns < 0.0} {
  puts "FAIL: setup slack $wns ps on [llength $failing] endpoints"
  exit 1
}
puts "PASS: setup slack $wns ps"
exit 0
