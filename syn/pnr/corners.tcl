# Figures of a routed make pnr block at both corners, for check.py. The flow
# sources this at the end of its final report, with the extracted parasitics
# already read.
set report [open $::env(REPORTS_DIR)/cnk_figures.txt w]
set block [ord::get_db_block]

# Cells and macros, fillers and tap cells excluded
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && ![string match "*WELLTAP*" [$master getType]]
            && ![string match "ENDCAP*" [$master getType]]} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "macros $macros"

# Core area and utilization of the instances in it
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "core_area_um2 %.1f" $core_area]
set placed_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller]} {
    set placed_area [expr {$placed_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}
puts $report [format "utilization_percent %.1f" [expr {100.0 * $placed_area / $core_area}]]

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# Worst slack per corner, in ps
foreach corner $::env(CORNERS) {
  puts $report [format "setup_%s_ps %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $report [format "hold_%s_ps %.1f" $corner [sta::worst_slack -min -corner $corner]]
}
close $report

# Worst paths per corner, for the reader
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -fields {slew cap fanout} \
      > $::env(REPORTS_DIR)/cnk_paths_${corner}_${delay}.txt
  }
}
