// ============================================================================
// scw_rxword_if.sv : aligned and descrambled receive words
// ============================================================================

interface scw_rxword_if;
  import scw_pkg::*;

  // One word per cycle while valid, in frame order
  logic                   valid;
  llr_word_t              llr;
  logic [WORD_IDX_W-1:0]  word_idx;
  // Alignment word of this frame, held from word 0 to word 71
  logic                   aw_hit;
  logic                   aw_polarity;
  // Set with word 0 of the frame of the third hit, and of each relock
  logic                   lock_start;

  modport src(
      output valid,
      output llr,
      output word_idx,
      output aw_hit,
      output aw_polarity,
      output lock_start
  );

  modport dst(
      input valid,
      input llr,
      input word_idx,
      input aw_hit,
      input aw_polarity,
      input lock_start
  );
endinterface
