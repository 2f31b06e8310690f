# ============================================================================
# limit_repair.tcl : slew and load repair after the last hold cells
# ============================================================================

# Hold repair after global routing inserts cells that no later repair of
# slew and load sees, and extraction after detailed routing raised the slew
# of such cells at the macro pins of scw_wmem above the limit. The limits
# are repaired here once more. Larger drivers take delay off some of the
# hold paths, so hold is repaired again before the changed nets are routed.
#
# The slew margin here is 40 %, twice SLEW_MARGIN. Extraction put a 240 um
# net of scw_proc.1 from one inverter to two macro pins at 1.39 times its
# slew on global-route parasitics, 344 ps after 248 ps, which the 20 %
# margin had passed.
#
# Where LIMIT_WIRE_LENGTH is set, longer wires are buffered as well. The
# hold cells that follow only split nets, so no later segment is longer.
set limit_slew_margin 40
set limit_wire_args {}
if {[info exists ::env(LIMIT_WIRE_LENGTH)]} {
  set limit_wire_args [list -max_wire_length $::env(LIMIT_WIRE_LENGTH)]
}

log_cmd estimate_parasitics -global_routing
log_cmd repair_design \
  -slew_margin $limit_slew_margin \
  -cap_margin $::env(CAP_MARGIN) \
  {*}$limit_wire_args \
  -verbose

# The platform's hold buffers are kept out of this last hold repair. It put
# them back as the last cell before the macro pins whose drivers had just
# been resized, and 46 of them missed the slew limit after extraction.
set_dont_use {HB*xp67_ASAP7*}
log_cmd repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -verbose

# Legal rows and routes for the changed nets
log_cmd global_route -start_incremental
log_cmd detailed_placement
log_cmd global_route -end_incremental
log_cmd estimate_parasitics -global_routing
