# Widen the core of a unit whose ports need more edge than its cells give.
# The pin placer takes every second track of M4 and M5, about ten pins a
# micron of edge, and eight are counted here to leave room at the corners.
set pins_per_micron 8.0
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
set pins [llength [$block getBTerms]]
set side_for_pins [expr {$pins / $pins_per_micron / 4.0}]
set utilization [expr {$::env(CORE_UTILIZATION) / 100.0}]
if {$side_for_pins * $side_for_pins * $utilization > $area} {
  set ::env(CORE_UTILIZATION) [format %.2f [expr {100.0 * $area / ($side_for_pins * $side_for_pins)}]]
  puts "floorplan: $pins pins set the core, utilization $::env(CORE_UTILIZATION)%"
}
