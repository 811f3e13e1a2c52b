# Macro placement of a make pnr block, which RTLMP then leaves alone
#
# Two styles, named per block in blocks.mk (PNR_MACRO_STYLE):
#
# rows     Macro rows along the bottom and top edges of the core. The fakeram
#          pins sit on the left edge of each macro, so the macros of a row are
#          spaced wider than their halo to leave room for the pin escapes. Rows
#          go to the bottom and top in turn, and the standard cells fill the
#          band between. A top row keeps half a micron from the core edge,
#          because place_macro snaps to the row grid and may move a macro up.
#
# columns  Macro columns in facing pairs across the core. The left column of a
#          pair is mirrored (MY), so its pins sit on its right edge, and the
#          right column is not (R0), so both pin edges face the band of
#          standard cells between them and every pin leaves on its own
#          horizontal track. For macros with hundreds of pins on one edge,
#          which do not escape through the gap between two macros of a row.
#          PNR_MACRO_COLUMNS columns (an even number) are filled tallest-first
#          with the next macro in name order going to the lowest column.
#
# PNR_MACRO_GAP is the space between neighbouring macros of a row or a column.
set macro_gap $::env(PNR_MACRO_GAP)
set macro_style $::env(PNR_MACRO_STYLE)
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
    set master [$inst getMaster]
    lappend macros [list [$inst getName] \
      [expr {double([$master getWidth]) / $dbu}] \
      [expr {double([$master getHeight]) / $dbu}]]
  }
}
set macros [lsort -index 0 -dictionary $macros]

if {$macro_style eq "rows"} {
  # Shelf packing, left to right
  set rows {}
  set row {}
  set row_width 0.0
  set row_height 0.0
  foreach entry $macros {
    lassign $entry name width height
    if {[llength $row] > 0 && $row_width + $width > $core_ux - $core_lx} {
      lappend rows [list $row_height $row]
      set row {}
      set row_width 0.0
      set row_height 0.0
    }
    lappend row [list $name $row_width]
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
} elseif {$macro_style eq "columns"} {
  set columns $::env(PNR_MACRO_COLUMNS)
  if {$columns < 2 || $columns % 2 != 0} {
    utl::error FLW 2 "PNR_MACRO_COLUMNS must be an even number of at least 2, not $columns"
  }
  # Fill: each macro goes to the column with the least height so far
  for {set c 0} {$c < $columns} {incr c} {
    set fill($c) 0.0
    set width($c) 0.0
    set members($c) {}
  }
  foreach entry $macros {
    lassign $entry name w h
    set best 0
    for {set c 1} {$c < $columns} {incr c} {
      if {$fill($c) < $fill($best)} {
        set best $c
      }
    }
    lappend members($best) [list $name $fill($best)]
    set fill($best) [expr {$fill($best) + $h + $macro_gap}]
    set width($best) [expr {max($width($best), $w)}]
  }
  # Pairs share the core width equally; the left column of a pair starts at
  # the pair's left edge, the right column ends at its right edge
  set pair_width [expr {($core_ux - $core_lx) / ($columns / 2)}]
  for {set c 0} {$c < $columns} {incr c} {
    set height [expr {$fill($c) - $macro_gap}]
    if {$height > $core_uy - $core_ly - $snap_margin} {
      utl::error FLW 3 "macro column $c needs [format %.1f $height] um, the core is [format %.1f [expr {$core_uy - $core_ly}]] um high"
    }
    set pair_lx [expr {$core_lx + ($c / 2) * $pair_width}]
    foreach member $members($c) {
      lassign $member name y
      if {$c % 2 == 0} {
        set x $pair_lx
        set orient MY
      } else {
        set x [expr {$pair_lx + $pair_width - $width($c) - $snap_margin}]
        set orient R0
      }
      place_macro -macro_name $name -location [list $x [expr {$core_ly + $y}]] -orientation $orient
    }
  }
  puts "Placed [llength $macros] macros in $columns columns"
} else {
  utl::error FLW 4 "PNR_MACRO_STYLE must be rows or columns, not $macro_style"
}
