// ============================================================================
// m58_miter.sv : vote under original and faulted reached register
// ============================================================================

module m58_miter
  import scw_pkg::*;
#(
    parameter logic GATE_ANNOUNCE_RESET = 1'b0,
    parameter logic GATE_REACHED_RESET  = 1'b0,
    parameter int   SLOT_CNT_W          = 4
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   flush,
    input logic                   announce_next,
    input logic                   reached_next,
    input logic                   target_slot,
    input logic [FRAME_IDX_W-1:0] target_frame,
    input logic [FRAME_IDX_W-1:0] reached_frame,
    input logic [ SLOT_CNT_W-1:0] arm_slot_end,
    input logic                   slot_end,
    input logic [ SLOT_CNT_W-1:0] slot_count
);

  // --------------------------------------------------------------------------
  // Announce and reached registers of the deframer
  // --------------------------------------------------------------------------
  // The gate reset values are taken from the faulted copy. The data that the
  // deframer registers with them are free inputs here.
  logic gold_announce;
  logic gold_reached;
  logic gate_announce;
  logic gate_reached;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      gold_announce <= 1'b0;
      gold_reached  <= 1'b0;
      gate_announce <= GATE_ANNOUNCE_RESET;
      gate_reached  <= GATE_REACHED_RESET;
    end else begin
      gold_announce <= announce_next;
      gold_reached  <= reached_next;
      gate_announce <= announce_next;
      gate_reached  <= reached_next;
    end
  end

  // --------------------------------------------------------------------------
  // Original and faulted vote
  // --------------------------------------------------------------------------
  logic                   gold_arm;
  logic                   gold_arm_slot;
  logic [FRAME_IDX_W-1:0] gold_arm_frame_idx;
  logic [            1:0] gold_hold;
  logic                   gate_arm;
  logic                   gate_arm_slot;
  logic [FRAME_IDX_W-1:0] gate_arm_frame_idx;
  logic [            1:0] gate_hold;

  scw_ohp_vote #(
      .SLOT_CNT_W(SLOT_CNT_W)
  ) u_gold (
      .clk          (clk),
      .rst          (rst),
      .clear        (flush),
      .announce     (gold_announce),
      .target_slot  (target_slot),
      .target_frame (target_frame),
      .reached      (gold_reached),
      .reached_frame(reached_frame),
      .arm_slot_end (arm_slot_end),
      .slot_end     (slot_end),
      .slot_count   (slot_count),
      .arm          (gold_arm),
      .arm_slot     (gold_arm_slot),
      .arm_frame_idx(gold_arm_frame_idx),
      .hold         (gold_hold)
  );

  scw_ohp_vote #(
      .SLOT_CNT_W(SLOT_CNT_W)
  ) u_gate (
      .clk          (clk),
      .rst          (rst),
      .clear        (flush),
      .announce     (gate_announce),
      .target_slot  (target_slot),
      .target_frame (target_frame),
      .reached      (gate_reached),
      .reached_frame(reached_frame),
      .arm_slot_end (arm_slot_end),
      .slot_end     (slot_end),
      .slot_count   (slot_count),
      .arm          (gate_arm),
      .arm_slot     (gate_arm_slot),
      .arm_frame_idx(gate_arm_frame_idx),
      .hold         (gate_hold)
  );

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------
  // Every register of the vote is compared, so that the induction starts
  // from equal votes. Both copies power up with equal contents.
  always_comb begin
    assert (gold_arm == gate_arm);
    assert (gold_arm_slot == gate_arm_slot);
    assert (gold_arm_frame_idx == gate_arm_frame_idx);
    assert (gold_hold == gate_hold);
    assert (u_gold.votes == u_gate.votes);
    assert (u_gold.vote_slot == u_gate.vote_slot);
    assert (u_gold.vote_frame == u_gate.vote_frame);
    assert (u_gold.pending == u_gate.pending);
    assert (u_gold.pending_end == u_gate.pending_end);
  end

endmodule
