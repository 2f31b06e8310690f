// ============================================================================
// scw_txfrm_sva.sv : framer FIFO, frame, countdown and last-frame checks
// ============================================================================

module scw_txfrm_sva
  import scw_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   tvalid,
    input logic                   tready,
    input logic                   accept,
    input logic [            6:0] stored,
    input logic [            2:0] queued,
    input logic                   pop,
    input logic                   need_head,
    input logic                   need_next,
    input logic                   frame_start,
    input logic                   running,
    input logic                   tx_valid,
    input logic                   tx_first,
    input logic                   commit,
    input logic [ OH_COUNT_W-1:0] countdown_q,
    input logic [ OH_COUNT_W-1:0] countdown,
    input logic                   pending_q,
    input logic [ OH_COUNT_W-1:0] lead_q,
    input logic                   desc_last,
    input logic                   desc_short,
    input logic [      MEM_W-1:0] desc_memory,
    input logic [BLOCK_IDX_W-1:0] desc_blocks,
    input logic                   enc_valid,
    input logic                   enc_term,
    input logic [      POS_W-1:0] enc_pos
);

  // --------------------------------------------------------------------------
  // Client handshake and FIFO
  // --------------------------------------------------------------------------
  a_accept_ready :
  assert property (@(posedge clk) accept |-> tvalid && tready);

  a_ready_in_reset :
  assert property (@(posedge clk) rst |-> !tready);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) stored <= 7'(TX_FIFO_DEPTH));

  a_ready_room :
  assert property (@(posedge clk) disable iff (rst) tready |-> stored < 7'(TX_FIFO_DEPTH));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) queued <= 3'd4 && 7'(queued) <= stored);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (rst) pop |-> queued != '0);

  // A block that the gearbox needs is already in the read-ahead queue.
  a_head_ready :
  assert property (@(posedge clk) disable iff (rst) need_head |-> queued >= 3'd1);

  a_next_ready :
  assert property (@(posedge clk) disable iff (rst) need_next |-> queued >= 3'd2);

  // --------------------------------------------------------------------------
  // Frame timing
  // --------------------------------------------------------------------------
  a_frame_period :
  assert property (@(posedge clk) disable iff (rst)
      frame_start |=> !frame_start [* WORDS_PER_FRAME - 1] ##1 frame_start);

  a_map_lead :
  assert property (@(posedge clk) disable iff (rst)
      frame_start |-> ##TX_MAP_LEAD tx_valid && tx_first);

  a_first_word :
  assert property (@(posedge clk) disable iff (rst) tx_first |-> $past(frame_start, TX_MAP_LEAD));

  a_valid_steady :
  assert property (@(posedge clk) disable iff (rst) tx_valid |=> tx_valid);

  a_running_valid :
  assert property (@(posedge clk) disable iff (rst) tx_valid |-> running);

  // --------------------------------------------------------------------------
  // Countdown
  // --------------------------------------------------------------------------
  a_count_down :
  assert property (@(posedge clk) disable iff (rst)
      frame_start && countdown_q > OH_COUNT_W'(1) |-> countdown == countdown_q - 1'b1);

  a_count_commit :
  assert property (@(posedge clk) disable iff (rst)
      frame_start && running && countdown_q == OH_COUNT_W'(1) |-> commit && countdown == '0);

  a_count_begin :
  assert property (@(posedge clk) disable iff (rst)
      frame_start && running && countdown_q == '0 && pending_q |-> countdown == lead_q);

  a_count_hold :
  assert property (@(posedge clk) disable iff (rst) !frame_start |-> countdown == countdown_q);

  a_commit_frame :
  assert property (@(posedge clk) disable iff (rst) commit |-> frame_start);

  // --------------------------------------------------------------------------
  // Last frame
  // --------------------------------------------------------------------------
  // Every valid block of a last frame ends before the CRC, which closes
  // position 11-M.
  function automatic bit blocks_fit(logic [BLOCK_IDX_W-1:0] count, logic short_rows,
                                    logic [MEM_W-1:0] memory);
    int k;
    k = short_rows ? NUM_COLS - 3 : NUM_COLS - 4;
    return OH_BITS + CLIENT_W * int'(count) <= (POS_PER_FRAME - int'(memory)) * k * Z - CRC_W;
  endfunction

  a_last_blocks :
  assert property (@(posedge clk) disable iff (rst) frame_start |=> !desc_last || blocks_fit(
      desc_blocks, desc_short, desc_memory
  ));

  a_term_place :
  assert property (@(posedge clk) disable iff (rst)
      enc_valid && enc_term |-> enc_pos >= POS_W'(POS_PER_FRAME - MAX_MEMORY));

  c_last_memory_2 :
  cover property (@(posedge clk) disable iff (rst)
      frame_start ##1 desc_last && desc_memory == MEM_W'(MIN_MEMORY));
  c_last_memory_3 :
  cover property (@(posedge clk) disable iff (rst)
      frame_start ##1 desc_last && desc_memory == MEM_W'(MAX_MEMORY));
  c_term_memory_3 :
  cover property (@(posedge clk) disable iff (rst)
      enc_valid && enc_term && enc_pos == POS_W'(POS_PER_FRAME - MAX_MEMORY));

  c_commit :
  cover property (@(posedge clk) disable iff (rst) commit);
  c_full :
  cover property (@(posedge clk) disable iff (rst) stored == 7'(TX_FIFO_DEPTH));

endmodule

bind scw_txfrm scw_txfrm_sva u_txfrm_sva (
    .clk        (clk),
    .rst        (path_rst),
    .tvalid     (s_axis.tvalid),
    .tready     (s_axis.tready),
    .accept     (accept),
    .stored     (stored),
    .queued     (queued),
    .pop        (pop),
    .need_head  (need_head),
    .need_next  (need_next),
    .frame_start(frame_start),
    .running    (u_build.running_q),
    .tx_valid   (tx_valid),
    .tx_first   (tx_first),
    .commit     (ctl.commit),
    .countdown_q(u_build.countdown_q),
    .countdown  (ctl.countdown),
    .pending_q  (u_build.pending_q),
    .lead_q     (u_build.lead_q),
    .desc_last  (desc_last),
    .desc_short (desc_short),
    .desc_memory(desc_memory),
    .desc_blocks(desc_blocks),
    .enc_valid  (to_enc.valid),
    .enc_term   (to_enc.term),
    .enc_pos    (to_enc.pos)
);
