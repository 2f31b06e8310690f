// ============================================================================
// scw_txctl_if.sv : arm request and transmit chain state
// ============================================================================

interface scw_txctl_if;
  import scw_pkg::*;

  // Accepted arm, one cycle
  logic                  arm;
  logic                  arm_slot;
  logic [OH_COUNT_W-1:0] arm_lead;

  // Chain state after any frame start of this cycle
  logic                  running;
  logic                  active_slot;
  logic                  pending;
  logic                  pending_slot;
  logic [OH_COUNT_W-1:0] countdown;
  logic [7:0]            chain_frames;
  logic [1:0]            in_use;

  // Events
  logic                  frame_start;
  logic                  commit;
  logic                  start_refused;

  modport regs(
      output arm,
      output arm_slot,
      output arm_lead,
      input running,
      input active_slot,
      input pending,
      input pending_slot,
      input countdown,
      input chain_frames,
      input in_use,
      input frame_start,
      input commit,
      input start_refused
  );

  modport tx(
      input arm,
      input arm_slot,
      input arm_lead,
      output running,
      output active_slot,
      output pending,
      output pending_slot,
      output countdown,
      output chain_frames,
      output in_use,
      output frame_start,
      output commit,
      output start_refused
  );
endinterface
