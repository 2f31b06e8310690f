# ============================================================================
# reset_timed.tcl : reset ports timed again after the floorplan
# ============================================================================

set reset_ports [get_ports -quiet {rst rst_n}]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
