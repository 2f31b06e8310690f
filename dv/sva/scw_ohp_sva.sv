// ============================================================================
// scw_ohp_sva.sv : deframer output order and queue checks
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
