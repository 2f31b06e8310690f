# ============================================================================
# reset_untimed.tcl : reset ports untimed before placement
# ============================================================================

# The reset net of a unit is one unbuffered net to every register until the
# repair after global placement. Timed as it stands, its slew would steer
# sizing in the floorplan and weight in timing-driven placement, so its paths
# are false here. reset_timed.tcl takes the exception back before the
# constraints are written, and every later step times the reset in full.
set reset_ports [get_ports -quiet {rst rst_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
