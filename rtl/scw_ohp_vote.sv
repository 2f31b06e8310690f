// ============================================================================
// scw_ohp_vote.sv : announcement vote and arm timing
// ============================================================================

module scw_ohp_vote
  import scw_pkg::*;
#(
    parameter int SLOT_CNT_W = 4
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   clear,
    // Trusted overhead that carries an announcement
    input  logic                   announce,
    input  logic                   target_slot,
    input  logic [FRAME_IDX_W-1:0] target_frame,
    // Frame whose position 0 has its verdict, trusted or not
    input  logic                   reached,
    input  logic [FRAME_IDX_W-1:0] reached_frame,
    // Slot count at which the arm is presented, less one slot end
    input  logic [ SLOT_CNT_W-1:0] arm_slot_end,
    // Exit phase 5 and the slot ends counted before it
    input  logic                   slot_end,
    input  logic [ SLOT_CNT_W-1:0] slot_count,
    output logic                   arm,
    output logic                   arm_slot,
    output logic [FRAME_IDX_W-1:0] arm_frame_idx,
    // Target slots held from the third vote up to the arm cycle, one-hot
    output logic [            1:0] hold
);

  localparam int VOTES = 3;
  localparam int VOTES_W = $clog2(VOTES + 1);
  localparam logic [VOTES_W-1:0] VOTES_FULL = VOTES_W'(VOTES);
  localparam logic [VOTES_W-1:0] VOTES_LAST = VOTES_W'(VOTES - 1);

  logic [    VOTES_W-1:0] votes;
  logic                   vote_slot;
  logic [FRAME_IDX_W-1:0] vote_frame;
  logic                   pending;
  logic [ SLOT_CNT_W-1:0] pending_end;
  logic                   ended;
  logic                   agree;

  // --------------------------------------------------------------------------
  // Vote
  // --------------------------------------------------------------------------
  // A pair ends once the frame at its target index has its verdict, so that
  // a later switch to the same slot and index modulo 16 is voted afresh. An
  // announcement in that same frame is counted after the end.
  assign ended = reached && reached_frame == vote_frame;
  assign agree = votes != '0 && !ended && target_slot == vote_slot && target_frame == vote_frame;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      votes      <= '0;
      vote_slot  <= 1'b0;
      vote_frame <= '0;
    end else if (announce) begin
      if (agree) begin
        if (votes != VOTES_FULL) votes <= votes + 1'b1;
      end else begin
        votes      <= VOTES_W'(1'b1);
        vote_slot  <= target_slot;
        vote_frame <= target_frame;
      end
    end else if (ended) begin
      votes <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Arm
  // --------------------------------------------------------------------------
  logic third;

  assign third = announce && agree && votes == VOTES_LAST;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      pending       <= 1'b0;
      pending_end   <= '0;
      arm           <= 1'b0;
      arm_slot      <= 1'b0;
      arm_frame_idx <= '0;
    end else begin
      arm <= pending && slot_end && slot_count == pending_end;
      if (third) begin
        pending       <= 1'b1;
        pending_end   <= arm_slot_end;
        arm_slot      <= target_slot;
        arm_frame_idx <= target_frame;
      end else if (pending && slot_end && slot_count == pending_end) begin
        pending <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot hold
  // --------------------------------------------------------------------------
  // The arm register still shows the slot in its own cycle, in which the
  // window control takes it over.
  always_comb begin
    hold = '0;
    if (pending || arm) hold[arm_slot] = 1'b1;
    if (third) hold[target_slot] = 1'b1;
  end

endmodule
