# Macro rows along the bottom and top edges of the core
# The fakeram pins sit on the left edge of each macro, so the macros of a row
# are spaced wider than their halo to leave room for the pin escapes. Rows go
# to the bottom and top in turn, and the standard cells fill the band between.
# A top row keeps half a micron from the core edge, because place_macro snaps
# to the row grid and may move a macro up. A block whose macros have many pins
# names a wider gap in blocks.mk.
set macro_gap $::env(PNR_MACRO_GAP)
set snap_margin 0.5

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 -dictionary $macros]

# Shelf packing, left to right
set rows {}
set row {}
set row_width 0.0
set row_height 0.0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {[llength $row] > 0 && $row_width + $width > $core_ux - $core_lx} {
    lappend rows [list $row_height $row]
    set row {}
    set row_width 0.0
    set row_height 0.0
  }
  lappend row [list [lindex $entry 0] $row_width]
  set row_width [expr {$row_width + $width + $macro_gap}]
  set row_height [expr {max($row_height, $height)}]
}
if {[llength $row] > 0} {
  lappend rows [list $row_height $row]
}

set bottom $core_ly
set top $core_uy
set index 0
foreach shelf $rows {
  lassign $shelf height members
  if {$index % 2 == 0} {
    set y $bottom
    set bottom [expr {$bottom + $height + $macro_gap}]
  } else {
    set top [expr {$top - $height - $snap_margin}]
    set y $top
    set top [expr {$top - $macro_gap}]
  }
  foreach member $members {
    lassign $member name offset
    place_macro -macro_name $name -location [list [expr {$core_lx + $offset}] $y] -orientation R0
  }
  incr index
}
if {$bottom > $top} {
  utl::error FLW 1 "macro rows need [format %.1f [expr {$bottom - $top}]] um more core height"
}
puts "Placed [llength $macros] macros in [llength $rows] rows"
