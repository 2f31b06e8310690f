// ============================================================================
// scw_ohp_sva.sv : deframer output, queue and vote checks
// ============================================================================

module scw_ohp_sva
  import scw_pkg::*;
#(
    parameter int QUEUE_W = 5
) (
    input logic             clk,
    input logic             rst,
    input logic             flush,
    input logic             push,
    input logic             pop,
    input logic             keep,
    input logic             deliver,
    input logic             frame_start,
    input logic             emit,
    input logic [QUEUE_W:0] write_ptr,
    input logic [QUEUE_W:0] read_ptr,
    input logic             tvalid,
    input logic             tuser
);

  localparam logic [QUEUE_W:0] DEPTH = (QUEUE_W + 1)'(2 ** QUEUE_W);

  logic [QUEUE_W:0] used;

  assign used = write_ptr - read_ptr;

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------
  no_overflow :
  assert property (@(posedge clk) disable iff (rst || flush) push |-> used < DEPTH || pop);

  no_underflow :
  assert property (@(posedge clk) disable iff (rst || flush) pop |-> used != '0);

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  // One block per cycle at most, and each one read from the queue in order.
  block_follows_pop :
  assert property (@(posedge clk) disable iff (rst || flush) tvalid |-> $past(pop));

  marker_with_block :
  assert property (@(posedge clk) disable iff (rst) tuser |-> tvalid);

  undelivered_frames_stay :
  assert property (@(posedge clk) disable iff (rst || flush) keep |-> deliver);

  overhead_never_kept :
  assert property (@(posedge clk) disable iff (rst || flush) frame_start && emit |-> !keep);

endmodule

bind scw_ohp_asm scw_ohp_sva #(
    .QUEUE_W(QUEUE_W)
) u_ohp_sva (
    .clk        (clk),
    .rst        (rst),
    .flush      (flush),
    .push       (push),
    .pop        (pop),
    .keep       (keep),
    .deliver    (deliver),
    .frame_start(frame_start),
    .emit       (emit),
    .write_ptr  (write_ptr),
    .read_ptr   (read_ptr),
    .tvalid     (tvalid),
    .tuser      (tuser)
);

// ============================================================================
// Announcement vote
// ============================================================================
/* verilator lint_off DECLFILENAME */
module scw_ohp_vote_sva
  import scw_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   clear,
    input logic                   announce,
    input logic                   target_slot,
    input logic [FRAME_IDX_W-1:0] target_frame,
    input logic                   reached,
    input logic [FRAME_IDX_W-1:0] reached_frame,
    input logic                   third
);

  localparam int RUN_W = 2;
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(3);
  localparam logic [RUN_W-1:0] RUN_LAST = RUN_W'(2);

  // --------------------------------------------------------------------------
  // Agreeing run since the pair started or its target was reached
  // --------------------------------------------------------------------------
  logic [      RUN_W-1:0] run;
  logic                   run_slot;
  logic [FRAME_IDX_W-1:0] run_frame;
  logic                   run_over;
  logic                   same_pair;

  assign run_over  = reached && reached_frame == run_frame;
  assign same_pair = target_slot == run_slot && target_frame == run_frame;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      run       <= '0;
      run_slot  <= 1'b0;
      run_frame <= '0;
    end else if (announce && same_pair && run != '0 && !run_over) begin
      run <= (run == RUN_FULL) ? run : run + 1'b1;
    end else if (announce) begin
      run       <= RUN_W'(1);
      run_slot  <= target_slot;
      run_frame <= target_frame;
    end else if (run_over) begin
      run <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Vote
  // --------------------------------------------------------------------------
  // Both come from the verdict of the same position 0.
  announce_with_reach :
  assert property (@(posedge clk) disable iff (rst || clear) announce |-> reached);

  // A pair arms at the third agreeing announcement after it started or after
  // its target frame was last reached, and at no other.
  arm_needs_three_fresh :
  assert property (@(posedge clk) disable iff (rst || clear)
      third |-> announce && same_pair && run == RUN_LAST && !run_over);

  three_fresh_arm :
  assert property (@(posedge clk) disable iff (rst || clear)
      announce && same_pair && run == RUN_LAST && !run_over |-> third);

endmodule
/* verilator lint_on DECLFILENAME */

bind scw_ohp_vote scw_ohp_vote_sva u_ohp_vote_sva (
    .clk          (clk),
    .rst          (rst),
    .clear        (clear),
    .announce     (announce),
    .target_slot  (target_slot),
    .target_frame (target_frame),
    .reached      (reached),
    .reached_frame(reached_frame),
    .third        (third)
);
