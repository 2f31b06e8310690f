# ============================================================================
# port_hold.tcl : wider hold uncertainty on output paths during repair
# ============================================================================

# Extraction after detailed routing moves the launch of a path to an output
# but not the boundary clock that captures it, so such a path can lose more
# hold slack than HOLD_SLACK_MARGIN holds. Where PORT_HOLD_UNCERTAINTY is
# set, the hold repairs see that uncertainty from clk to clk_boundary, and it
# is taken back after each repair, so no report and no written constraint
# holds it.
proc port_hold_widen {} {
  if {[info exists ::env(PORT_HOLD_UNCERTAINTY)]} {
    set_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_boundary] \
      $::env(PORT_HOLD_UNCERTAINTY)
  }
}

proc port_hold_restore {} {
  if {[info exists ::env(PORT_HOLD_UNCERTAINTY)]} {
    unset_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_boundary]
  }
}
