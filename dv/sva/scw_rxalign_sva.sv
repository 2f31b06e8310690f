// ============================================================================
// scw_rxalign_sva.sv : aligner lock, word order and descrambling checks
// ============================================================================

module scw_rxalign_sva
  import scw_pkg::*;
(
    input logic                     clk,
    input logic                     clear,
    input logic                     decision_valid,
    input logic                     confirming,
    input logic [              1:0] hits,
    input logic                     check_hit,
    input logic [   WORD_IDX_W-1:0] word_idx,
    input logic                     gain,
    input logic                     lock,
    input logic                     out_valid,
    input logic [   WORD_IDX_W-1:0] out_word_idx,
    input logic                     out_lock_start,
    input logic [AW_BITS*LLR_W-1:0] out_aw_llr,
    input logic [AW_BITS*LLR_W-1:0] aligned_aw_planes
);

  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 1);

  logic [AW_BITS*LLR_W-1:0] aligned_aw_llr;

  always_comb begin
    for (int k = 0; k < AW_BITS; k++) begin
      for (int b = 0; b < LLR_W; b++) begin
        aligned_aw_llr[k*LLR_W+b] = aligned_aw_planes[b*AW_BITS+k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lock
  // --------------------------------------------------------------------------
  gain_after_three_hits :
  assert property (@(posedge clk) disable iff (clear)
    gain |-> decision_valid && confirming && hits == 2'(LOCK_HITS - 1) && check_hit && word_idx == '0);

  lock_rises_with_gain :
  assert property (@(posedge clk) disable iff (clear) $rose(lock) |-> $past(gain));

  // --------------------------------------------------------------------------
  // Word order
  // --------------------------------------------------------------------------
  delivery_starts_at_word0 :
  assert property (@(posedge clk) disable iff (clear) $rose(
      out_valid
  ) |-> out_word_idx == '0 && out_lock_start && lock);

  words_in_sequence :
  assert property (@(posedge clk) disable iff (clear)
    out_valid && out_word_idx != LAST_WORD |=> out_valid && out_word_idx == $past(
      out_word_idx
  ) + 1'b1);

  frame_wraps :
  assert property (@(posedge clk) disable iff (clear)
    out_valid && out_word_idx == LAST_WORD |=> !out_valid || out_word_idx == '0);

  word_index_in_range :
  assert property (@(posedge clk) disable iff (clear) out_valid |-> out_word_idx <= LAST_WORD);

  // --------------------------------------------------------------------------
  // Descrambling
  // --------------------------------------------------------------------------
  aw_bits_in_clear :
  assert property (@(posedge clk) disable iff (clear)
    out_valid && out_word_idx == '0 |-> out_aw_llr == $past(
      aligned_aw_llr
  ));

endmodule

bind scw_rxalign scw_rxalign_sva u_rxalign_sva (
    .clk(clk),
    .clear(clear),
    .decision_valid(stage_valid[3]),
    .confirming(state == CONFIRM),
    .hits(hits),
    .check_hit(check_hit),
    .word_idx(word_idx),
    .gain(gain),
    .lock(rxctl.lock),
    .out_valid(out.valid),
    .out_word_idx(out.word_idx),
    .out_lock_start(out.lock_start),
    .out_aw_llr(out.llr[AW_BITS-1:0]),
    .aligned_aw_planes({
      delay2[5][AW_BITS-1:0],
      delay2[4][AW_BITS-1:0],
      delay2[3][AW_BITS-1:0],
      delay2[2][AW_BITS-1:0],
      delay2[1][AW_BITS-1:0],
      delay2[0][AW_BITS-1:0]
    })
);
