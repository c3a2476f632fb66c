# minimum core
# A unit of a few cells would get a core narrower than a flop beside the tap cells, and a unit laid out alone
# can have more ports than the edge of a core sized by its cells can hold. The utilization is lowered until the
# core reaches KC_MIN_CORE_AREA and its perimeter gives every port KC_PORT_PITCH um.
set design_area [expr { [rsz::design_area] * 1e12 }]
set ports [llength [[ord::get_db_block] getBTerms]]
set side [expr { $ports * $::env(KC_PORT_PITCH) / 4.0 }]
set floor [expr { max($::env(KC_MIN_CORE_AREA), $side * $side) }]
set core_area [expr { 100.0 * $design_area / $::env(CORE_UTILIZATION) }]
if { $core_area < $floor } {
  set ::env(CORE_UTILIZATION) [expr { 100.0 * $design_area / $floor }]
  puts [format "design area %.1f um2, %d ports, utilization lowered to %.2f%% for a core of %.0f um2" \
    $design_area $ports $::env(CORE_UTILIZATION) $floor]
}
