# minimum core
# A unit of a few cells would get a core narrower than a flop beside the tap cells, so the utilization is
# lowered until the core reaches KC_MIN_CORE_AREA.
set design_area [expr { [rsz::design_area] * 1e12 }]
set core_area [expr { 100.0 * $design_area / $::env(CORE_UTILIZATION) }]
if { $core_area < $::env(KC_MIN_CORE_AREA) } {
  set ::env(CORE_UTILIZATION) [expr { 100.0 * $design_area / $::env(KC_MIN_CORE_AREA) }]
  puts [format "design area %.1f um2, utilization lowered to %.2f%% for a core of %s um2" $design_area \
    $::env(CORE_UTILIZATION) $::env(KC_MIN_CORE_AREA)]
}
