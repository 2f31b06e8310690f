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

# Edge nets of one load
# Detailed routing took some long nets of scw_proc.1 that run along the die
# edge through the pin escapes in short pieces on every layer, and their
# slew came out of extraction at up to 2.6 times its global-route figure.
# Where EDGE_NET_LENGTH is set, every net of one load whose driver and load
# both lie within EDGE_NET_BAND um of the edge and that spans more than
# EDGE_NET_LENGTH um gets a buffer halfway along it, ahead of the slew repair
# below, which then sees the new nets on their own routes. A limit on all wires
# had cost setup on the permutation paths, which this leaves alone.
if {[info exists ::env(EDGE_NET_LENGTH)]} {
  set block [ord::get_db_block]
  set dbu   [$block getDbUnitsPerMicron]
  set die   [$block getDieArea]
  set span  [expr {$::env(EDGE_NET_LENGTH) * $dbu}]
  set band  [expr {$::env(EDGE_NET_BAND) * $dbu}]

  proc edge_distance {box die} {
    set x [expr {([$box xMin] + [$box xMax]) / 2}]
    set y [expr {([$box yMin] + [$box yMax]) / 2}]
    return [expr {min($x - [$die xMin], [$die xMax] - $x, $y - [$die yMin], [$die yMax] - $y)}]
  }

  set edge_nets {}
  foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL" || [llength [$net getBTerms]] > 0} {
      continue
    }
    set iterms [$net getITerms]
    if {[llength $iterms] != 2} {
      continue
    }
    set driver {}
    set load {}
    foreach iterm $iterms {
      if {[$iterm isOutputSignal]} {
        set driver $iterm
      } elseif {[$iterm isInputSignal]} {
        set load $iterm
      }
    }
    if {$driver eq {} || $load eq {}} {
      continue
    }
    set from [[$driver getInst] getBBox]
    set to   [[$load getInst] getBBox]
    set length [expr {abs([$from xMin] - [$to xMin]) + abs([$from yMin] - [$to yMin])}]
    if {$length <= $span || [edge_distance $from $die] > $band || [edge_distance $to $die] > $band} {
      continue
    }
    lappend edge_nets [list [[$load getInst] getName]/[[$load getMTerm] getName] \
                         [expr {([$from xMin] + [$to xMin]) / 2.0 / $dbu}] \
                         [expr {([$from yMin] + [$to yMin]) / 2.0 / $dbu}] \
                         [expr {$length / double($dbu)}]]
  }

  puts "edge nets over $::env(EDGE_NET_LENGTH) um: [llength $edge_nets]"
  log_cmd global_route -start_incremental
  foreach edge_net $edge_nets {
    lassign $edge_net pin x y length
    puts [format "  %s %.1f um" $pin $length]
    insert_buffer -buffer_cell $::env(EDGE_NET_BUFFER) \
      -load_pins [sta::find_pin $pin] -location [list $x $y] \
      -buffer_name edge_buffer -net_name edge_net
  }
  log_cmd detailed_placement
  log_cmd global_route -end_incremental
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
source [file join [file dirname [info script]] port_hold.tcl]
port_hold_widen
log_cmd repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -verbose
port_hold_restore

# Legal rows and routes for the changed nets
log_cmd global_route -start_incremental
log_cmd detailed_placement
log_cmd global_route -end_incremental
log_cmd estimate_parasitics -global_routing
