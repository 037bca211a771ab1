# Figures of the finished layout, one per line, for scripts/pnr_figures.py
# Runs after the flow's final report, on the extracted wires.

set figures_path $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_path w]

# Slack per corner
foreach corner $::env(CORNERS) {
  puts $figures "setup_slack $corner [worst_slack -max -corner $corner]"
  puts $figures "hold_slack $corner [worst_slack -min -corner $corner]"
}

# Cells, macros and area
# Fill, decap and tap cells are left out of the cell count and the area.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures "cell_area $cell_area"
puts $figures "macro_area $macro_area"
puts $figures "core_area $core_area"
puts $figures "die_area $die_area"

# Unrouted nets
# A signal net with two or more pins and no wire at all is counted.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "routed_nets $nets"
puts $figures "unrouted_nets $unrouted"

close $figures
puts "figures written to $figures_path"
