# Layout figures of the finished unit

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/figures.txt w]

# Count the signal nets and those with wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $out "nets $nets routed $routed"

# Take the worst slacks at every corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $out [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Count the logic cells and their area, leaving out fill, decap and tap cells
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $out [format "cells %d area %.2f" $cells $area]
close $out
puts "figures: written to $::env(REPORTS_DIR)/figures.txt"
