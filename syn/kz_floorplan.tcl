# =============================================================================
# kz_floorplan.tcl : core size from cell area or pin count
# =============================================================================

# A unit such as kz_bus has more pins than the edge of a core at
# CORE_UTILIZATION can take, and the pin placer then fails. The utilization
# is lowered until the die edge holds every pin with at most three quarters
# of its places taken. The pins are three tracks apart (PLACE_PINS_ARGS),
# 1.44 um on the Metal3 edges and 1.26 um on the Metal4 edges, and the wider
# spacing is taken for all four.
set pin_spacing 1.44
set pin_share   0.75

set block  [ord::get_db_block]
set micron [expr {double([$block getDbUnitsPerMicron])}]

# Cell area and pins
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] / $micron / $micron}]
}
set pin_count [llength [$block getBTerms]]

# Core side for the area and for the pins
set utilization $::env(CORE_UTILIZATION)
set area_side [expr {sqrt($cell_area * 100.0 / $utilization)}]
set die_side  [expr {$pin_count * $pin_spacing / (4 * $pin_share)}]
set pin_side  [expr {$die_side - 2 * $::env(CORE_MARGIN)}]

if {$pin_side > $area_side} {
  set ::env(CORE_UTILIZATION) [format "%.2f" [expr {100.0 * $cell_area / ($pin_side * $pin_side)}]]
}
puts [format "floorplan: %d pins, %.0f um2 of cells, core %.0f um for the cells and %.0f um for the pins, utilization %s %%" \
          $pin_count $cell_area $area_side $pin_side $::env(CORE_UTILIZATION)]
