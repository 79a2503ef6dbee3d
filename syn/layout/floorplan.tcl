# Core size for the pins

# A unit cut out of the block can have more ports than the edge of a core
# sized by its cells holds. The core is therefore grown until the pins fill
# at most half of the pin slots along the die edge, which lowers the
# utilization of that unit below the config's value.
set pin_fill 0.5
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]

# Count the pins and the cell area
set pins [llength [$block getBTerms]]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# Count the slots per micron of a square die's side
# Horizontal pins take the left and right edges, vertical pins the top and
# bottom, each two tracks apart as place_pins spaces them by default.
set slots_per_side 0.0
foreach layer_name $::env(PIN_LAYERS) {
  set pitch [expr {double([[$tech findLayer $layer_name] getPitch]) / $dbu}]
  set slots_per_side [expr {$slots_per_side + 1.0 / (2.0 * $pitch)}]
}

# Grow the core where the pins need a longer edge than the cells
set utilization $::env(CORE_UTILIZATION)
set cell_side [expr {sqrt($area * 100.0 / $utilization)}]
set pin_side [expr {$pins / ($pin_fill * 2.0 * $slots_per_side) - 2.0 * $::env(CORE_MARGIN)}]
if {$pin_side > $cell_side} {
  set ::env(CORE_UTILIZATION) [format "%.2f" [expr {$area * 100.0 / ($pin_side * $pin_side)}]]
  puts [format "floorplan: %d pins need a core side of %.1f um against %.1f um for the cells, utilization %s%%" \
    $pins $pin_side $cell_side $::env(CORE_UTILIZATION)]
} else {
  puts [format "floorplan: %d pins fit the core side of %.1f um, utilization %s%%" \
    $pins $cell_side $utilization]
}
