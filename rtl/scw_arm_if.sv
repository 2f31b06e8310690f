// ============================================================================
// scw_arm_if.sv : voted profile switch from deframer to window control
// ============================================================================

interface scw_arm_if;
  import scw_pkg::*;

  logic                   arm;
  logic                   slot;
  logic [FRAME_IDX_W-1:0] frame_idx;
  // Loss of lock clears the vote
  logic                   clear;

  modport ohp(
      output arm,
      output slot,
      output frame_idx,
      input clear
  );

  modport wctl(
      input arm,
      input slot,
      input frame_idx,
      output clear
  );
endinterface
