# ============================================================================
# hold_repair.tcl : hold repair after the clock tree, wider cell limit
# ============================================================================

# The clock tree step's own repair stops at the default limit of inserted hold
# cells. This pass takes up the ends that are left, with HOLD_BUFFER_PERCENT as
# its limit. A hold cell is placed only where the path keeps the setup margin
# of SETUP_SLACK_MARGIN, because slack spent here on placement parasitics was
# seen to be missing once the routes were known.
source [file join [file dirname [info script]] port_hold.tcl]

log_cmd estimate_parasitics -placement
port_hold_widen
log_cmd repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
  -verbose
port_hold_restore

# Legal rows for the new cells
log_cmd detailed_placement
check_placement -verbose
