# Macro fence inside the pin ring
# A block whose port pins take nearly every track along the die edge cannot
# have a macro against that edge: the pins behind it must climb out through
# the few tracks between the macro and the edge, and the router shorts them
# there. We fence the macros 20 um inside the core on every side, so that
# every pin keeps room to turn into the core.
set margin 20.0
lassign [ord::get_core_area] core_lx core_ly core_ux core_uy

set ::env(RTLMP_FENCE_LX) [expr {$core_lx + $margin}]
set ::env(RTLMP_FENCE_LY) [expr {$core_ly + $margin}]
set ::env(RTLMP_FENCE_UX) [expr {$core_ux - $margin}]
set ::env(RTLMP_FENCE_UY) [expr {$core_uy - $margin}]
puts "macro_fence: macros within ($::env(RTLMP_FENCE_LX), $::env(RTLMP_FENCE_LY)) ($::env(RTLMP_FENCE_UX), $::env(RTLMP_FENCE_UY))"
