// ============================================================================
// m12_miter.sv : row-block syndromes of original and faulted copy
// ============================================================================

module m12_miter
  import scw_pkg::*;
(
    input logic                         clk,
    input logic                         rst,
    input logic                         pos_valid,
    input group_lanes_t                 lanes,
    input logic         [WORD_BITS-1:0] hard,
    input logic                         mask_b1,
    input logic                         mask_b2,
    input logic                         mask_b3
);

  // --------------------------------------------------------------------------
  // Exit word timer
  // --------------------------------------------------------------------------
  // A position exits whole, words 0 to 5 in consecutive cycles, and its valid
  // is taken at word 0 and held to word 5.
  logic [PHASE_W-1:0] phase;
  logic               held_valid;
  logic               word_valid;

  assign word_valid = (phase == '0) ? pos_valid : held_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase      <= '0;
      held_valid <= 1'b0;
    end else begin
      phase      <= (phase == PHASE_W'(NUM_PHASES - 1)) ? '0 : phase + 1'b1;
      held_valid <= word_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Original and faulted units
  // --------------------------------------------------------------------------
  logic gold_done;
  logic gold_nonzero;
  logic gate_done;
  logic gate_nonzero;

  scw_ohp_syn u_gold (
      .clk       (clk),
      .rst       (rst),
      .word_valid(word_valid),
      .word_first(phase == '0),
      .word_last (phase == PHASE_W'(NUM_PHASES - 1)),
      .slot_end  (phase == PHASE_W'(NUM_PHASES - 1)),
      .lanes     (lanes),
      .hard      (hard),
      .mask_b1   (mask_b1),
      .mask_b2   (mask_b2),
      .mask_b3   (mask_b3),
      .done      (gold_done),
      .nonzero   (gold_nonzero)
  );

  scw_ohp_syn_mutant u_gate (
      .clk       (clk),
      .rst       (rst),
      .word_valid(word_valid),
      .word_first(phase == '0),
      .word_last (phase == PHASE_W'(NUM_PHASES - 1)),
      .slot_end  (phase == PHASE_W'(NUM_PHASES - 1)),
      .lanes     (lanes),
      .hard      (hard),
      .mask_b1   (mask_b1),
      .mask_b2   (mask_b2),
      .mask_b3   (mask_b3),
      .done      (gate_done),
      .nonzero   (gate_nonzero)
  );

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------
  // The held B1 to B3 sums are compared as well, because they can wait
  // unread through any number of idle cycles and defeat the induction. Both
  // copies power up with equal contents, so no reset is needed before the
  // first comparison.
  always_comb begin
    assert (gold_done == gate_done);
    assert (gold_nonzero == gate_nonzero);
    assert (u_gold.syndrome == u_gate.syndrome);
    assert (u_gold.next_b1 == u_gate.next_b1);
    assert (u_gold.next_b2 == u_gate.next_b2);
    assert (u_gold.later_b2 == u_gate.later_b2);
    for (int d = 0; d < 3; d++) assert (u_gold.held_b3[d] == u_gate.held_b3[d]);
  end

endmodule
