# ============================================================================
# macro_fence.tcl : macros kept clear of the die edge
# ============================================================================

# Pins sit on every track of the die edge. A macro placed against the edge
# leaves them a gap of one halo to escape through, which the router cannot
# clear, so the macros are fenced this far inside the core.
set fence_margin 10.0

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [expr {double([$block getDbUnitsPerMicron])}]

set ::env(RTLMP_FENCE_LX) [expr {[$core xMin] / $dbu + $fence_margin}]
set ::env(RTLMP_FENCE_LY) [expr {[$core yMin] / $dbu + $fence_margin}]
set ::env(RTLMP_FENCE_UX) [expr {[$core xMax] / $dbu - $fence_margin}]
set ::env(RTLMP_FENCE_UY) [expr {[$core yMax] / $dbu - $fence_margin}]
