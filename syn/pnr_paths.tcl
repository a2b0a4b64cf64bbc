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

# A top that is itself a unit of its block keeps the budgets of its own ports, so its parts share
# the time that those budgets leave inside it.
array set outer {}
if {$::env(SHM_PATHS_OUTER) ne ""} {
  source $::env(SHM_PNR_BUDGETS)
  lassign [split $::env(SHM_PATHS_OUTER) /] outer_block outer_unit
  foreach {direction port figure} [shm_port_budgets $outer_block $outer_unit] {
    set outer($port) $figure
    if {$direction eq "in"} {
      set_input_delay $figure -clock core_clk [get_ports $port]
    } else {
      set_output_delay $figure -clock core_clk [get_ports $port]
    }
  }
}

# The laid-out units that synthesis kept as modules. Any other module belongs to the glue, and
# so does a unit below the size threshold, which the report names.
set units {}
set merged {}
foreach unit $::env(SHM_PATHS_UNITS) {
  set cell [get_cells -quiet $unit]
  if {[llength $cell] == 1 && [get_property $cell is_hierarchical]} {
    lappend units $unit
  } else {
    lappend merged $unit
  }
}

# Units laid out under an alias go by it. Instances that share an alias are laid out once, so
# each port of theirs is one node of the budgets, which must suit every instance.
array set alias {}
set alias_names {}
if {[info exists ::env(SHM_PATHS_ALIASES)]} {
  foreach unit $::env(SHM_PATHS_UNITS) name $::env(SHM_PATHS_ALIASES) {
    if {$name ne ""} {
      set alias($unit) $name
      lappend alias_names $name
    }
  }
}

proc node {unit} {
  global alias
  return [expr {[info exists alias($unit)] ? $alias($unit) : $unit}]
}

# a node name is the unit, a dot and the port, and a unit name may hold dots itself
proc split_port {name} {
  regexp {^(.*)\.([^.]+)$} $name -> unit port
  return [list $unit $port]
}

proc owner {name} {
  global units
  foreach unit $units {
    if {[string first "$unit/" $name] == 0} {
      return $unit
    }
  }
  return top
}

proc bus {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

# the port of a unit that a leaf pin inside it connects to, found by the name of its net and,
# inside a module kept within the unit, by the net outside each port of that module
proc port_of {pin unit} {
  set net [get_nets -of_objects $pin]
  for {set depth 0} {$depth < 8} {incr depth} {
    set name [get_full_name $net]
    set prefix "$unit/"
    set local [string range $name [string length $prefix] end]
    if {[string first $prefix $name] == 0 && [string first / $local] < 0
        && [llength [get_pins -quiet "$unit/$local"]] == 1} {
      return [bus $local]
    }
    set hpin [get_pins -quiet $name]
    if {[llength $hpin] != 1 || ![get_property $hpin is_hierarchical]} {
      break
    }
    set net [get_nets -of_objects $hpin]
  }
  error "no port of $unit found for [get_full_name $pin]"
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
# has no layout. The threshold leaves half of the default for wire and buffers. A path also
# takes budgets when a unit on it would not fit between the defaults of its ports with the
# target margin of the constraints below. A crossing from a chip input or to a chip output is
# left to the defaults.
set threshold 300
set target 0.3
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

# Each part of a path also becomes a constraint between the points that bound it: the launch,
# the capture, or the allotted arrival at a unit port. The longest delay of each part is kept.
proc record {path_end} {
  global threshold target named crossing signature
  set parts [parts $path_end]
  set count [llength $parts]
  set total [lindex $parts end 3]
  set from_chip [is_port [lindex $parts 0 1]]
  set to_chip [is_port [lindex $parts end 2]]

  set parts_seen {}
  set previous 0.0
  for {set k 0} {$k < $count} {incr k} {
    lassign [lindex $parts $k] owner entry_pin exit_pin arrival
    if {$owner eq "top"} {
      set entry [expr {$k == 0 ? ($from_chip ? "chip" : "launch") : [lindex $parts_seen end 2]}]
      set exit [expr {$k == $count - 1 ? ($to_chip ? "chip" : "capture") : ""}]
    } else {
      set entry [expr {$k == 0 ? "launch" : "[node $owner].[port_of $entry_pin $owner]"}]
      set exit [expr {$k == $count - 1 ? "capture" : "[node $owner].[port_of $exit_pin $owner]"}]
    }
    lappend parts_seen [list [node $owner] $entry $exit [expr {$arrival - $previous}]]
    set previous $arrival
  }
  # glue between two units ends at the next unit's port
  for {set k 0} {$k < $count} {incr k} {
    lassign [lindex $parts_seen $k] owner entry exit delay
    if {$exit eq "" && $k < $count - 1} {
      set exit [lindex $parts_seen [expr {$k + 1}] 1]
    }
    if {$owner ne "top" && $k > 0 && [lindex $parts_seen [expr {$k - 1}] 0] ne "top"} {
      keep part [list net [lindex $parts_seen [expr {$k - 1}] 2] $entry] 0.0
    }
    if {"chip" ni [list $entry $exit] && !($entry eq "launch" && $exit eq "capture")} {
      keep part [list $owner $entry $exit] $delay
    }
  }

  # a unit that would not fit between the defaults of its ports with the target margin
  set crowded 0
  foreach seen $parts_seen {
    lassign $seen owner entry exit delay
    if {$owner eq "top" || ($entry eq "launch" && $exit eq "capture")} {
      continue
    }
    set window [expr {$entry eq "launch" || $exit eq "capture" ? 2350.0 : 1700.0}]
    if {(1.0 + $target) * ($delay + 200.0) - 200.0 > $window} {
      set crowded 1
    }
  }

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
    set from [expr {$driver eq "top" ? "top" :
      "[node $driver].[port_of [lindex $parts $i 2] $driver]"}]
    set to [expr {$receiver eq "top" ? "top" :
      "[node $receiver].[port_of [lindex $parts $j 1] $receiver]"}]
    set key [list $from $to]
    keep before $key $exit
    keep glue $key [expr {$entry - $exit}]
    keep after $key [expr {$total - $entry}]
    keep loss $key $total

    if {$driver eq "top"} {
      set budgeted [expr {$entry > $threshold}]
    } elseif {$receiver eq "top"} {
      set budgeted [expr {$total - $exit > $threshold}]
    } else {
      set budgeted [expr {$entry > $threshold && $total - $exit > $threshold}]
    }
    if {$budgeted || $crowded || $from in $named || $to in $named} {
      set crossing($key) 1
    }
    lappend keys $key
  }
  if {[info exists keys]} {
    set signature($keys) 1
  }
}

# the worst path to each endpoint through every bus of every unit
array set before {}
array set glue {}
array set after {}
array set loss {}
array set crossing {}
array set signature {}
array set part {}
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

# Budgets
# A budgeted port gets an allotted arrival A. An input takes A as its maximum delay and an
# output takes the period less the skew less A, so two ports on one net add up to the period
# less the skew. A port left to the defaults stands at 600 ps, or at 2,350 ps for an output.
# Every part must fit its window with a margin m in proportion to its delay before placement
# and 200 ps more, which stands for the ports and wires of a short part. With n = (1 + m) (d +
# 200) - 200 for a part of delay d:
#   launch to output         A(out) >= n
#   input to capture         2950 - A(in) >= n
#   input to output          A(out) - A(in) >= n + 50, because a clocked unit adds the skew at
#                            both ports, and n - 50 for a unit without a clock
#   glue between two ports   A(in) - A(out) >= n
# A part between two ports left to the defaults is not a constraint here. A net from a budgeted
# port to one left to the defaults only keeps the arrival at or before the default.
# The largest margin m that all parts meet is found by bisection, each step a check of the
# difference constraints by Bellman-Ford. The budgets are the middle of the earliest and the
# latest solution at a tenth less than that margin.
# Every unit port on a path with a budgeted crossing takes a budget, so that the default of a
# port nearby does not take the time of the units on the path.
set budget_ports {}
foreach keys [array names signature] {
  set budgeted 0
  foreach key $keys {
    if {[info exists crossing($key)]} {
      set budgeted 1
    }
  }
  if {!$budgeted} {
    continue
  }
  foreach key $keys {
    foreach port $key {
      if {$port ne "top" && $port ni $budget_ports} {
        lappend budget_ports $port
      }
    }
  }
}

# and so does every port that meets a budgeted one
set grown 1
while {$grown} {
  set grown 0
  foreach key [array names before] {
    lassign $key from to
    if {"top" in $key || ($from in $budget_ports) == ($to in $budget_ports)} {
      continue
    }
    lappend budget_ports [expr {$from in $budget_ports ? $to : $from}]
    set grown 1
  }
}
set clockless {}
foreach unit $units {
  if {[llength [get_pins -quiet $unit/i_clk]] == 0} {
    lappend clockless [node $unit]
  }
}

# A unit port on a net of a top port takes that port's figure, so the top's budgets are kept
# exactly. A top port without a budget stands at the default, which an output that also drives
# another unit only has to meet.
proc top_port_of {unit name} {
  set direction [expr {[string match o_* $name] ? "output" : "input"}]
  foreach pin [get_pins -quiet $unit/$name*] {
    if {[bus [get_name $pin]] ne $name} {
      continue
    }
    foreach port [get_ports -quiet -of_objects [get_nets -quiet -of_objects $pin]] {
      if {[get_property $port direction] eq $direction} {
        return [bus [get_full_name $port]]
      }
    }
  }
  return ""
}

array set feeds {}
foreach key [array names before] {
  lassign $key from to
  if {$to ne "top"} {
    set feeds($from) 1
  }
}

array set fixed {}
array set kept {}
foreach unit $units {
  set buses {}
  foreach pin [get_pins $unit/*] {
    lappend buses [bus [get_name $pin]]
  }
  foreach name [lsort -unique $buses] {
    if {$name in {i_clk i_rst_n}} {
      continue
    }
    set port [top_port_of $unit $name]
    if {$port eq ""} {
      continue
    }
    set figure [expr {[info exists outer($port)] ? $outer($port) : 600}]
    if {[info exists outer($port)]} {
      set kept($unit.$name) 1
    }
    set fixed($unit.$name) [expr {[string match o_* $name] ? $period - $unit_skew - $figure : $figure}]
  }
}

# An output left to the defaults closes its own unit's part at 2,350 ps. As the start of the
# glue or unit after it, it stands at 600 ps like an input, because the default of the receiver
# assumes a path that arrives by then.
proc anchor_value {node} {
  global period unit_skew
  lassign [split_port $node] unit name
  return [expr {[string match o_* $name] ? $period - $unit_skew - 600 : 600}]
}

# edges u -> v with weight w stand for x(v) - x(u) <= w
proc constraints {margin} {
  global part budget_ports clockless period unit_skew fixed feeds kept
  set end [expr {$period - $unit_skew}]
  set edges {}
  foreach key [array names part] {
    lassign $key owner entry exit
    set need [expr {(1.0 + $margin) * ($part($key) + 200.0) - 200.0}]
    if {$owner eq "net"} {
      set need 0.0
    } elseif {$owner ne "top" && $entry ne "launch" && $exit ne "capture"} {
      set need [expr {$need + ($owner in $clockless ? -$unit_skew : $unit_skew)}]
    }
    set from [expr {$entry eq "launch" ? "zero" : $entry}]
    set to [expr {$exit eq "capture" ? "end" : $exit}]
    set free [expr {($from in $budget_ports || [info exists fixed($from)]) +
                    ($to in $budget_ports || [info exists fixed($to)])}]
    if {$from ni $budget_ports && ![info exists fixed($from)] && $owner in {top net}
        && [string match *.o_* $from]} {
      set from [string map {.o_ .start_o_} $from]
    }
    if {$free == 0} {
      continue
    }
    lappend edges [list $to $from [expr {-$need}]]
    if {$owner eq "net" && $free == 2} {
      lappend edges [list $from $to 0.0]
    }
  }
  set nodes [list zero end]
  foreach edge $edges {
    foreach node [lrange $edge 0 1] {
      if {$node ni $nodes} {
        lappend nodes $node
      }
    }
  }
  lappend edges [list zero end $end] [list end zero [expr {-$end}]]
  foreach node [lrange $nodes 2 end] {
    if {[info exists fixed($node)] && [info exists feeds($node)] && ![info exists kept($node)]} {
      lappend edges [list zero $node $fixed($node)] [list $node zero 0.0]
    } elseif {[info exists fixed($node)]} {
      lappend edges [list zero $node $fixed($node)] [list $node zero [expr {-$fixed($node)}]]
    } elseif {$node in $budget_ports} {
      lappend edges [list zero $node $end] [list $node zero 0.0]
    } else {
      set value [expr {[string match *.start_o_* $node] ? 600 : [anchor_value $node]}]
      lappend edges [list zero $node $value] [list $node zero [expr {-$value}]]
    }
  }
  return [list $nodes $edges]
}

# shortest distances from the zero node, or nothing when a cycle is negative
proc bellman_ford {nodes edges} {
  foreach node $nodes {
    set dist($node) inf
  }
  set dist(zero) 0.0
  for {set round 0} {$round <= [llength $nodes]} {incr round} {
    set changed 0
    foreach edge $edges {
      lassign $edge u v w
      if {$dist($u) ne "inf" && ($dist($v) eq "inf" || $dist($u) + $w < $dist($v) - 1e-6)} {
        set dist($v) [expr {$dist($u) + $w}]
        set changed 1
      }
    }
    if {!$changed} {
      return [array get dist]
    }
  }
  return {}
}

set low -1.0
set high 4.0
if {[llength [bellman_ford {*}[constraints $low]]] == 0} {
  error "the budgets have no solution even with negative margin"
}
for {set step 0} {$step < 30} {incr step} {
  set middle [expr {($low + $high) / 2}]
  if {[llength [bellman_ford {*}[constraints $middle]]] > 0} {
    set low $middle
  } else {
    set high $middle
  }
}
set margin $low
lassign [constraints [expr {$margin - 0.1 * abs($margin)}]] nodes edges
array set latest [bellman_ford $nodes $edges]
set reversed {}
foreach edge $edges {
  lassign $edge u v w
  lappend reversed [list $v $u $w]
}
array set backward [bellman_ford $nodes $reversed]

array set budget {}
foreach port [array names kept] {
  if {$port ni $budget_ports} {
    lappend budget_ports $port
  }
}
foreach port $budget_ports {
  if {![info exists latest($port)]} {
    set arrival $fixed($port)
  } else {
    set earliest [expr {-$backward($port)}]
    set arrival [expr {round(($earliest + $latest($port)) / 20.0) * 10}]
  }
  lassign [split_port $port] unit name
  if {[string match o_* $name]} {
    set budget([list $unit out $name]) [expr {$period - $unit_skew - $arrival}]
  } else {
    set budget([list $unit in $name]) $arrival
  }
}

# crossings, worst first, with their budgets
set report [open $::env(SHM_PATHS_REPORT) w]
puts $report [format "margin %.2f of the delay before placement and 200 ps" $margin]
puts $report [format "%-34s %-34s %7s %7s %7s %7s %7s %7s" from to driver glue receiver \
  slack output input]
set rows {}
foreach key [array names before] {
  lappend rows [list [expr {$period - $unit_skew - $loss($key)}] $key]
}
foreach row [lsort -real -index 0 $rows] {
  lassign $row slack key
  lassign $key from to
  set out_key [list [lindex [split_port $from] 0] out [lindex [split_port $from] 1]]
  set in_key [list [lindex [split_port $to] 0] in [lindex [split_port $to] 1]]
  set output [expr {[info exists budget($out_key)] ? [format %.0f $budget($out_key)] : "-"}]
  set input [expr {[info exists budget($in_key)] ? [format %.0f $budget($in_key)] : "-"}]
  puts $report [format "%-34s %-34s %7.1f %7.1f %7.1f %7.1f %7s %7s" $from $to $before($key) \
    $glue($key) $after($key) $slack $output $input]
}
if {[llength $merged] > 0} {
  puts $report "merged into the glue: $merged"
}
close $report

# budgets per unit, as entries of the switch in syn/pnr_budgets.tcl, under the unit's alias
# where it has one and otherwise under its module
array set entries {}
foreach key [lsort [array names budget]] {
  lassign $key unit direction port
  if {$unit in $alias_names} {
    set module $unit
  } else {
    set module [regsub {\$.*} [get_property [get_cells $unit] ref_name] {}]
  }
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
