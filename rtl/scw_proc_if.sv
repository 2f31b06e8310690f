// ============================================================================
// scw_proc_if.sv : window memory to one check processor
// ============================================================================

interface scw_proc_if;
  import scw_pkg::*;

  // Read side, phase k of slot s: word k of positions r to r-3
  logic                       rd_valid;
  logic        [ PHASE_W-1:0] rd_phase;
  post_word_t  [NUM_MATS-1:0] rd_post;
  // Row block r, held over the whole slot
  rb_desc_t                   rd_desc;

  // Write-back, phase k of the update made in slot s, at cycle 6(s+2)+k+WB_LAG
  logic                       wb_valid;
  logic        [ PHASE_W-1:0] wb_phase;
  delta_word_t [NUM_MATS-1:0] wb_delta;

  // Row block satisfied by the signs read, valid over slot s+2
  logic                       sat;

  modport mem(
      output rd_valid,
      output rd_phase,
      output rd_post,
      output rd_desc,
      input wb_valid,
      input wb_phase,
      input wb_delta,
      input sat
  );

  modport proc(
      input rd_valid,
      input rd_phase,
      input rd_post,
      input rd_desc,
      output wb_valid,
      output wb_phase,
      output wb_delta,
      output sat
  );
endinterface
