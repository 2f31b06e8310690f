// ============================================================================
// scw_exit_if.sv : decoded words at the window exit
// ============================================================================

interface scw_exit_if;
  import scw_pkg::*;

  // Word k of an exiting position at phase k, one per cycle
  logic                   valid;
  logic [PHASE_W-1:0]     phase;
  pos_tag_t               tag;
  // Row block of the same index as the position
  rb_desc_t               desc;
  logic [HIST_W-1:0]      hist_bin;
  logic [UPD_W-1:0]       updates;
  logic [WORD_BITS-1:0]   hard;
  logic [WORD_BITS-1:0]   zero;
  logic [WORD_BITS-1:0]   chan_sign;

  modport mem(
      output valid,
      output phase,
      output tag,
      output desc,
      output hist_bin,
      output updates,
      output hard,
      output zero,
      output chan_sign
  );

  modport sink(
      input valid,
      input phase,
      input tag,
      input desc,
      input hist_bin,
      input updates,
      input hard,
      input zero,
      input chan_sign
  );
endinterface
