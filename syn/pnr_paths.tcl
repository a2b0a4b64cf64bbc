suppress_msg 1212

set top $::env(SHM_PATHS_TOP)
set period 3000
set unit_skew 50

# standard cells first, so their picosecond unit holds
foreach lib $::env(SHM_PATHS_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SHM_PATHS_NETLIST)
link_design $top

# ideal clock, so every arrival is measured from the clock edge
create_clock -name core_clk -period $period [get_ports i_clk]
set inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay [expr {0.2 * $period}] -clock core_clk $inputs
set_output_delay [expr {0.2 * $period}] -clock core_clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_false_path -from [get_ports i_rst_n]

# units are the hierarchical instances of the top
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units [get_name $cell]
  }
}

proc owner {name} {
  global units
  foreach unit $units {
    if {[string match "$unit/*" $name]} {
      return $unit
    }
  }
  return top
}

proc bus {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

# the port of a unit that a leaf pin inside it connects to
proc port_of {pin unit} {
  set net [get_full_name [get_nets -of_objects $pin]]
  if {[regexp "^$unit/(\[^/\]+)\$" $net -> local]
      && [llength [get_pins -quiet "$unit/$local"]] == 1} {
    return [bus $local]
  }
  foreach hpin [get_pins -quiet -of_objects [get_nets -of_objects $pin] -hierarchical] {
    if {[regexp "^$unit/(\[^/\]+)\$" [get_full_name $hpin] -> local]} {
      return [bus $local]
    }
  }
  return ?
}

# A path is cut into parts by owner, a unit or the glue of the top. The arrival at the end of a
# part is that of its last point, and the last part ends at the required time.
proc parts {path_end} {
  global period
  set parts {}
  set current ""
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set this [owner [get_full_name $pin]]
    set arrival [get_property $point arrival]
    if {$this ne $current} {
      if {$current ne ""} {
        lappend parts [list $current $entry_pin $exit_pin $exit_arrival]
      }
      set current $this
      set entry_pin $pin
    }
    set exit_pin $pin
    set exit_arrival $arrival
  }
  lappend parts [list $current $entry_pin $exit_pin [expr {$period - [get_property $path_end slack]}]]
  return $parts
}

# Every crossing from one unit to the next is recorded with the arrival at the driver's port,
# the glue delay and the time from the receiver's port to the end of the path. A crossing
# between two units takes budgets when the time on both sides of it exceeds the threshold,
# because otherwise the unit on the long side times the whole path against the default. A
# crossing from or to the glue takes a budget when the glue side exceeds it, because the glue
# has no layout. The threshold leaves half of the default for wire and buffers. A crossing
# from a chip input or to a chip output is left to the defaults.
set threshold 300
set named $::env(SHM_PATHS_NAMED)

proc keep {name key value} {
  upvar #0 $name table
  if {![info exists table($key)] || $value > $table($key)} {
    set table($key) $value
  }
}

proc is_port {pin} {
  set name [get_full_name $pin]
  return [expr {[string first / $name] < 0 && [llength [get_ports -quiet $name]] == 1}]
}

# the latest arrival at a port, the longest time after it, and the share of the parts before it
# on its worst path
proc port_path {port before after total share} {
  global port_before port_after port_total port_share
  keep port_before $port $before
  keep port_after $port $after
  if {![info exists port_total($port)] || $total > $port_total($port)} {
    set port_total($port) $total
    set port_share($port) $share
  }
}

proc record {path_end} {
  global threshold named crossing
  set parts [parts $path_end]
  set count [llength $parts]
  set total [lindex $parts end 3]
  set from_chip [is_port [lindex $parts 0 1]]
  set to_chip [is_port [lindex $parts end 2]]

  for {set i 0} {$i < $count - 1} {incr i} {
    set driver [lindex $parts $i 0]
    if {$driver eq "top" && $i > 0} {
      continue
    }
    set j [expr {$i + 1}]
    while {$j < $count - 1 && [lindex $parts $j 0] eq "top"} {
      incr j
    }
    set receiver [lindex $parts $j 0]
    if {($driver eq "top" && $from_chip) || ($receiver eq "top" && $to_chip)} {
      continue
    }
    set exit [expr {$driver eq "top" ? 0.0 : [lindex $parts $i 3]}]
    set entry [expr {$receiver eq "top" ? $exit : [lindex $parts [expr {$j - 1}] 3]}]
    set from [expr {$driver eq "top" ? "top" : "$driver.[port_of [lindex $parts $i 2] $driver]"}]
    set to [expr {$receiver eq "top" ? "top" : "$receiver.[port_of [lindex $parts $j 1] $receiver]"}]
    set key [list $from $to]
    keep before $key $exit
    keep glue $key [expr {$entry - $exit}]
    keep after $key [expr {$total - $entry}]
    keep loss $key $total
    if {$driver ne "top"} {
      port_path $from $exit [expr {$total - $exit}] $total [expr {($i + 1.0) / $count}]
    }
    if {$receiver ne "top"} {
      port_path $to $entry [expr {$total - $entry}] $total [expr {double($j) / $count}]
    }

    if {$driver eq "top"} {
      set budgeted [expr {$entry > $threshold}]
    } elseif {$receiver eq "top"} {
      set budgeted [expr {$total - $exit > $threshold}]
    } else {
      set budgeted [expr {$entry > $threshold && $total - $exit > $threshold}]
    }
    if {$budgeted || $from in $named || $to in $named} {
      set crossing($key) 1
    }
  }
}

# the worst path to each endpoint through every bus of every unit
array set before {}
array set glue {}
array set after {}
array set loss {}
array set port_before {}
array set port_after {}
array set port_total {}
array set port_share {}
array set crossing {}
foreach unit $units {
  set buses {}
  foreach pin [get_pins $unit/*] {
    lappend buses [bus [get_name $pin]]
  }
  foreach port [lsort -unique $buses] {
    if {$port in {i_clk i_rst_n}} {
      continue
    }
    foreach path_end [find_timing_paths -through [get_pins $unit/$port*] -path_delay max \
        -group_path_count 400 -endpoint_path_count 1 -sort_by_slack] {
      record $path_end
    }
  }
}

# The slack at a budgeted port, between the latest arrival at it and the longest time after it,
# is shared equally between the parts of its worst path, the glue included. The port's figure
# is the arrival at it with the shares of the parts before it. An input takes that figure and
# an output takes the period less the skew and that figure, so two ports on one net add up to
# the period less the skew.
array set budget {}
proc port_budget {port} {
  global period unit_skew port_before port_after port_share budget
  set slack [expr {$period - $unit_skew - $port_before($port) - $port_after($port)}]
  set arrival [expr {round(($port_before($port) + $slack * $port_share($port)) / 10.0) * 10}]
  lassign [split $port .] unit name
  if {[string match o_* $name]} {
    set budget([list $unit out $name]) [expr {$period - $unit_skew - $arrival}]
  } else {
    set budget([list $unit in $name]) $arrival
  }
}
foreach key [array names crossing] {
  lassign $key from to
  foreach port [list $from $to] {
    if {$port ne "top"} {
      port_budget $port
    }
  }
}

# crossings, worst first, with their budgets
set report [open $::env(SHM_PATHS_REPORT) w]
puts $report [format "%-34s %-34s %7s %7s %7s %7s %7s %7s" from to driver glue receiver \
  slack output input]
set rows {}
foreach key [array names before] {
  lappend rows [list [expr {$period - $unit_skew - $loss($key)}] $key]
}
foreach row [lsort -real -index 0 $rows] {
  lassign $row slack key
  lassign $key from to
  set out_key [list [lindex [split $from .] 0] out [lindex [split $from .] 1]]
  set in_key [list [lindex [split $to .] 0] in [lindex [split $to .] 1]]
  set output [expr {[info exists crossing($key)] && [info exists budget($out_key)] ? \
    [format %.0f $budget($out_key)] : "-"}]
  set input [expr {[info exists crossing($key)] && [info exists budget($in_key)] ? \
    [format %.0f $budget($in_key)] : "-"}]
  puts $report [format "%-34s %-34s %7.1f %7.1f %7.1f %7.1f %7s %7s" $from $to $before($key) \
    $glue($key) $after($key) $slack $output $input]
}
close $report

# budgets per unit, as entries of the switch in syn/pnr_budgets.tcl
array set entries {}
foreach key [lsort [array names budget]] {
  lassign $key unit direction port
  set module [regsub {\$.*} [get_property [get_cells $unit] ref_name] {}]
  lappend entries($module) [format "        %-3s %-24s %4.0f" $direction $port $budget($key)]
}
set table [open $::env(SHM_PATHS_BUDGETS) w]
foreach module [lsort [array names entries]] {
  puts $table "    $::env(SHM_PATHS_BLOCK)/$module {"
  puts $table "      return {"
  puts $table [join $entries($module) "\n"]
  puts $table "      }"
  puts $table "    }"
}
close $table
