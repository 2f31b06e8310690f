// ============================================================================
// scw_txfrm_sva.sv : framer FIFO, frame, countdown and chain memory checks
// ============================================================================

module scw_txfrm_sva
  import scw_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input profile_t [           1:0] prof,
    input logic                      tvalid,
    input logic                      tready,
    input logic                      accept,
    input logic     [           6:0] stored,
    input logic     [           2:0] queued,
    input logic                      pop,
    input logic                      need_head,
    input logic                      need_next,
    input logic                      frame_start,
    input logic                      running,
    input logic                      tx_valid,
    input logic                      tx_first,
    input logic                      commit,
    input logic     [OH_COUNT_W-1:0] countdown_q,
    input logic     [OH_COUNT_W-1:0] countdown,
    input logic                      pending_q,
    input logic     [OH_COUNT_W-1:0] lead_q,
    input logic                      desc_slot,
    input logic                      desc_chain_start,
    input logic                      desc_last,
    input logic     [     MEM_W-1:0] desc_memory,
    input logic                      enc_valid,
    input logic     [ WORD_BITS-1:0] enc_data,
    input logic     [   PHASE_W-1:0] enc_phase,
    input logic     [     POS_W-1:0] enc_pos,
    input logic                      enc_slot,
    input logic                      enc_chain_start,
    input logic                      enc_term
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

  // A shift line stands in for $past, whose 48-cycle delay the simulator
  // builds far more slowly
  logic [TX_MAP_LEAD:1] start_line;

  always_ff @(posedge clk) start_line <= {start_line[TX_MAP_LEAD-1:1], frame_start};

  a_first_word :
  assert property (@(posedge clk) disable iff (rst) tx_first |-> start_line[TX_MAP_LEAD]);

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
  // Chain memory of the frame builder
  // --------------------------------------------------------------------------
  // The descriptor is read in the cycle after its frame start. A chain
  // starts with the first frame after a reset and after every last frame,
  // and keeps its slot and memory until then.
  logic             described;
  logic             framed;
  logic             last_q;
  logic             chain_slot_q;
  logic [MEM_W-1:0] chain_memory_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      described <= 1'b0;
      framed    <= 1'b0;
    end else begin
      described <= frame_start;
      if (described) framed <= 1'b1;
    end
    if (described) begin
      last_q <= desc_last;
      if (desc_chain_start) begin
        chain_slot_q   <= desc_slot;
        chain_memory_q <= desc_memory;
      end
    end
  end

  a_frame_memory :
  assert property (@(posedge clk) disable iff (rst)
      described |-> desc_memory inside {MEM_W'(MIN_MEMORY), MEM_W'(MAX_MEMORY)} &&
      desc_memory == prof[desc_slot].memory);

  a_chain_first :
  assert property (@(posedge clk) disable iff (rst) described && !framed |-> desc_chain_start);

  a_chain_after_last :
  assert property (@(posedge clk) disable iff (rst)
      described && framed |-> desc_chain_start == last_q);

  a_chain_memory :
  assert property (@(posedge clk) disable iff (rst)
      described && framed && !desc_chain_start |-> desc_slot == chain_slot_q &&
      desc_memory == chain_memory_q);

  // --------------------------------------------------------------------------
  // Frames at the encoder port
  // --------------------------------------------------------------------------
  // Word 0 of a frame carries the overhead fields up to the valid map, still
  // unscrambled. The memory and rows are read from the slot at word 0 only,
  // because the framer bench rewrites a slot as soon as the commit releases
  // it, while the last words of its chain are still on their way.
  localparam int MAP_BITS = (MAX_BLOCKS < WORD_BITS - OH_MAP_LSB) ? MAX_BLOCKS :
      WORD_BITS - OH_MAP_LSB;

  logic                word0;
  logic                port_framed;
  logic                frame_last_q;
  logic                frame_slot_q;
  logic [   MEM_W-1:0] frame_memory_q;
  logic                frame_short_q;
  logic                frame_last;
  logic [   MEM_W-1:0] frame_memory;
  logic                frame_short;
  logic [MAP_BITS-1:0] word0_map;

  assign word0        = enc_valid && enc_pos == '0 && enc_phase == '0;
  assign word0_map    = enc_data[OH_MAP_LSB+:MAP_BITS];
  assign frame_last   = word0 ? enc_data[OH_LAST_BIT] : frame_last_q;
  assign frame_memory = word0 ? prof[enc_slot].memory : frame_memory_q;
  assign frame_short  = word0 ? prof[enc_slot].rows == 3'd3 : frame_short_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      port_framed <= 1'b0;
    end else if (word0) begin
      port_framed <= 1'b1;
    end
    if (word0) begin
      frame_last_q   <= frame_last;
      frame_slot_q   <= enc_slot;
      frame_memory_q <= frame_memory;
      frame_short_q  <= frame_short;
    end
  end

  a_port_chain_first :
  assert property (@(posedge clk) disable iff (rst) word0 && !port_framed |-> enc_chain_start);

  a_port_chain_after_last :
  assert property (@(posedge clk) disable iff (rst)
      word0 && port_framed |-> enc_chain_start == frame_last_q);

  a_port_chain_memory :
  assert property (@(posedge clk) disable iff (rst)
      word0 && port_framed && !enc_chain_start |-> enc_slot == frame_slot_q &&
      frame_memory == frame_memory_q);

  // --------------------------------------------------------------------------
  // Termination positions
  // --------------------------------------------------------------------------
  // Exactly positions 12-M to 11 of a last frame are termination positions.
  a_term_exact :
  assert property (@(posedge clk) disable iff (rst)
      enc_valid && (word0 || port_framed) |-> enc_term == (frame_last && int'(enc_pos) >=
      POS_PER_FRAME - int'(frame_memory)));

  // --------------------------------------------------------------------------
  // Usable block slots of a last frame
  // --------------------------------------------------------------------------
  // Slot b is valid only when it ends before the CRC, at or before bit
  // (12-M)KZ - 32.
  function automatic bit map_usable(logic [MAP_BITS-1:0] map, logic short_rows,
                                    logic [MEM_W-1:0] memory);
    int k;
    int usable;
    k = short_rows ? NUM_COLS - MIN_ROWS : NUM_COLS - MAX_ROWS;
    usable = (POS_PER_FRAME - int'(memory)) * k * Z - CRC_W;
    for (int b = 0; b < MAP_BITS; b++) begin
      if (map[b] && OH_BITS + CLIENT_W * (b + 1) > usable) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_last_slots :
  assert property (@(posedge clk) disable iff (rst) word0 && frame_last |-> map_usable(
      word0_map, frame_short, frame_memory
  ));

  // --------------------------------------------------------------------------
  // Last-frame CRC
  // --------------------------------------------------------------------------
  // CRC-32 over the information bits of positions 12-2M to 11-M, less the
  // last 32 of position 11-M, which must hold it, C[31] first. The check
  // runs the register one bit at a time over each word of those positions.
  localparam logic [CRC_W-1:0] CRC_POLY_BITS = CRC_POLY;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(NUM_PHASES - 1);

  logic             crc_word;
  logic             crc_close;
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_next;
  logic             crc_bad;

  assign crc_word = enc_valid && frame_last && int'(enc_pos) >= POS_PER_FRAME -
      2 * int'(frame_memory) && int'(enc_pos) <= POS_PER_FRAME - 1 - int'(frame_memory);
  assign crc_close = crc_word && int'(enc_pos) == POS_PER_FRAME - 1 - int'(frame_memory);

  always_comb begin
    int info_bits;
    int place;
    crc_next = (crc_word && int'(enc_pos) == POS_PER_FRAME - 2 * int'(frame_memory) &&
                enc_phase == '0) ? CRC_INIT : crc_q;
    crc_bad = 1'b0;
    place = 0;
    info_bits = (frame_short ? NUM_COLS - MIN_ROWS : NUM_COLS - MAX_ROWS) * Z;
    if (crc_word) begin
      for (int i = 0; i < WORD_BITS; i++) begin
        place = int'(enc_phase) * WORD_BITS + i;
        if (crc_close && place >= info_bits - CRC_W && place < info_bits) begin
          if (enc_data[i] != crc_next[CRC_W-1-(place-(info_bits-CRC_W))]) crc_bad = 1'b1;
        end else if (place < info_bits) begin
          crc_next = {crc_next[CRC_W-2:0], 1'b0} ^
              ((crc_next[CRC_W-1] ^ enc_data[i]) ? CRC_POLY_BITS : '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (crc_word) crc_q <= crc_next;
  end

  a_crc :
  assert property (@(posedge clk) disable iff (rst) crc_close && port_framed |-> !crc_bad);

  c_last_memory_2 :
  cover property (@(posedge clk) disable iff (rst)
      word0 && frame_last && frame_memory == MEM_W'(MIN_MEMORY));
  c_last_memory_3 :
  cover property (@(posedge clk) disable iff (rst)
      word0 && frame_last && frame_memory == MEM_W'(MAX_MEMORY));
  c_crc_memory_2 :
  cover property (@(posedge clk) disable iff (rst)
      crc_close && enc_phase == LAST_PHASE && frame_memory == MEM_W'(MIN_MEMORY));
  c_crc_memory_3 :
  cover property (@(posedge clk) disable iff (rst)
      crc_close && enc_phase == LAST_PHASE && frame_memory == MEM_W'(MAX_MEMORY));
  c_chain_m2_m3 :
  cover property (@(posedge clk) disable iff (rst)
      word0 && port_framed && enc_chain_start && frame_memory_q == MEM_W'(MIN_MEMORY) &&
      frame_memory == MEM_W'(MAX_MEMORY));
  c_chain_m3_m2 :
  cover property (@(posedge clk) disable iff (rst)
      word0 && port_framed && enc_chain_start && frame_memory_q == MEM_W'(MAX_MEMORY) &&
      frame_memory == MEM_W'(MIN_MEMORY));

  c_commit :
  cover property (@(posedge clk) disable iff (rst) commit);
  c_full :
  cover property (@(posedge clk) disable iff (rst) stored == 7'(TX_FIFO_DEPTH));

endmodule

bind scw_txfrm scw_txfrm_sva u_txfrm_sva (
    .clk             (clk),
    .rst             (path_rst),
    .prof            (cfg.prof),
    .tvalid          (s_axis.tvalid),
    .tready          (s_axis.tready),
    .accept          (accept),
    .stored          (stored),
    .queued          (queued),
    .pop             (pop),
    .need_head       (need_head),
    .need_next       (need_next),
    .frame_start     (frame_start),
    .running         (u_build.running_q),
    .tx_valid        (tx_valid),
    .tx_first        (tx_first),
    .commit          (ctl.commit),
    .countdown_q     (u_build.countdown_q),
    .countdown       (ctl.countdown),
    .pending_q       (u_build.pending_q),
    .lead_q          (u_build.lead_q),
    .desc_slot       (desc_slot),
    .desc_chain_start(desc_chain_start),
    .desc_last       (desc_last),
    .desc_memory     (desc_memory),
    .enc_valid       (to_enc.valid),
    .enc_data        (to_enc.data),
    .enc_phase       (to_enc.phase),
    .enc_pos         (to_enc.pos),
    .enc_slot        (to_enc.slot),
    .enc_chain_start (to_enc.chain_start),
    .enc_term        (to_enc.term)
);
