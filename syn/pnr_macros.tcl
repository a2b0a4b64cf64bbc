# Half of the macros sit in a row along the bottom of the core and half along the top,
# mirrored, so the standard cells fill the band between them. The pins of every macro
# are on its left edge, so each one gets an even share of the row width as a channel
# on that side.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_width [ord::dbu_to_microns [$core dx]]
set core_top [ord::dbu_to_microns [$core yMax]]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# macros by name, so the copies of a table stay together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
set per_row [expr {([llength $macros] + 1) / 2}]

# placement on the site grid, from the core origin
set site_width 0.054
set row_height 0.270

set index 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set pitch [expr {$core_width / $per_row}]
  set column [expr {$index % $per_row}]
  set x [expr {($column + 1) * $pitch - $width - $halo_x}]
  set x [expr {$core_left + floor($x / $site_width) * $site_width}]
  if {$index < $per_row} {
    set y [expr {$core_bottom + ceil($halo_y / $row_height) * $row_height}]
    set orientation R0
  } else {
    set y [expr {$core_top - $height - $halo_y - $core_bottom}]
    set y [expr {$core_bottom + floor($y / $row_height) * $row_height}]
    set orientation MX
  }
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  incr index
}
