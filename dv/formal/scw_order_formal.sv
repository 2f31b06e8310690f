// ============================================================================
// scw_order_formal.sv : deframer client block order proof harness
// ============================================================================

module scw_order_formal
  import scw_pkg::*;
#(
    parameter int LEAVE_BOUND = 31,
    parameter int SLOT_END_DELAY = 26,
    parameter int QUEUE_MAX   = 7,
    parameter bit PRIMED      = 1'b1
) (
    input logic clk,
    input logic rst,

    // Register settings
    input logic        [1:0][2:0] rows,
    input lane_table_t [1:0]      lanes,

    // Window exit
    input logic                       exit_valid,
    input logic     [    PHASE_W-1:0] exit_phase,
    input pos_tag_t                   exit_tag,
    input rb_desc_t                   exit_desc,
    input logic     [     HIST_W-1:0] exit_hist_bin,
    input logic     [      UPD_W-1:0] exit_updates,
    input logic     [  WORD_BITS-1:0] exit_hard,
    input logic     [  WORD_BITS-1:0] exit_zero,
    input logic     [  WORD_BITS-1:0] exit_chan_sign,

    // Loss of lock
    input logic clear,

    // Choice of the watched block
    input logic pick
);

  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int BASE_W = 16;
  localparam int SPAN_W = $clog2(WORD_BITS + 1);
  localparam int WAIT_W = $clog2(LEAVE_BOUND + 1);
  localparam logic [BASE_W-1:0] BLOCK_FIRST = BASE_W'(OH_BITS);
  localparam int QUEUE_DEPTH = 32;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  // Block slots of a frame, floor((12 K Z - 512) / 1024)
  localparam int SLOTS_R3 = (POS_PER_FRAME * (NUM_COLS - 3) * Z - OH_BITS) / CLIENT_W;
  localparam int SLOTS_R4 = (POS_PER_FRAME * (NUM_COLS - 4) * Z - OH_BITS) / CLIENT_W;

  // ==========================================================================
  // Unit
  // ==========================================================================
  scw_cfg_if cfg ();
  scw_exit_if exitp ();
  scw_arm_if arm ();
  scw_axis_if m_axis ();
  scw_rxctl_if rxctl ();
  scw_event_if ev ();

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cfg.prof[s].rows      = rows[s];
      cfg.prof[s].num_edges = '0;
      cfg.prof[s].lanes     = lanes[s];
    end
  end

  assign cfg.slot_valid    = 2'b11;
  assign cfg.iters         = '0;
  assign cfg.offset        = '0;
  assign cfg.tx_en         = 1'b0;
  assign cfg.rx_en         = 1'b1;
  assign cfg.tx_start_slot = 1'b0;
  assign cfg.tx_rst        = 1'b0;
  assign cfg.rx_rst        = 1'b0;

  assign exitp.valid       = exit_valid;
  assign exitp.phase       = exit_phase;
  assign exitp.tag         = exit_tag;
  assign exitp.desc        = exit_desc;
  assign exitp.hist_bin    = exit_hist_bin;
  assign exitp.updates     = exit_updates;
  assign exitp.hard        = exit_hard;
  assign exitp.zero        = exit_zero;
  assign exitp.chan_sign   = exit_chan_sign;

  assign arm.clear         = clear;
  assign m_axis.tready     = 1'b1;

  scw_ohp u_ohp (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg),
      .exitp (exitp),
      .arm   (arm),
      .m_axis(m_axis),
      .rxctl (rxctl),
      .ev    (ev)
  );

  // ==========================================================================
  // Exit word and frame
  // ==========================================================================
  // Frame bits are numbered from the start of the frame's information bits.
  // Every count below restarts with a reset or a loss of lock.
  localparam logic [BASE_W-1:0] LAST_BIT = BASE_W'(OH_BITS + CLIENT_W - 1);

  logic                   init_q = 1'b1;
  logic                   word_q;
  logic                   quiet_q;
  logic [    PHASE_W-1:0] phase_q;
  pos_tag_t               tag_q;
  logic                   in_frame_q;
  logic [            2:0] frame_rows_q;
  logic [BLOCK_IDX_W-1:0] frame_slots_q;
  logic [ MAX_BLOCKS-1:0] frame_map_q;
  logic                   frame_deliver_q;
  logic [     BASE_W-1:0] base_q;

  logic                   word;
  logic                   frame_start;
  logic [            2:0] frame_rows;
  logic [BLOCK_IDX_W-1:0] frame_slots;
  logic [ MAX_BLOCKS-1:0] frame_map;
  logic                   frame_deliver;
  logic [     BASE_W-1:0] base;
  logic [     BASE_W-1:0] base_next;
  logic [     SPAN_W-1:0] span;
  logic [            9:0] first_at;
  logic [            9:0] last_at;
  logic                   first_here;
  logic                   last_here;
  logic [BLOCK_IDX_W-1:0] first_block;
  logic [BLOCK_IDX_W-1:0] last_block;
  logic                   first_selected;
  logic                   last_selected;

  assign word        = exit_valid && !rst;
  assign frame_start = word && exit_phase == '0 && exit_tag.pos == '0;

  always_comb begin
    int info_cols;
    int cols;
    frame_rows    = frame_start ? rows[exit_tag.slot] : frame_rows_q;
    frame_slots   = (frame_rows == 3'(MIN_ROWS)) ? BLOCK_IDX_W'(SLOTS_R3) : BLOCK_IDX_W'(SLOTS_R4);
    frame_map     = frame_start ? exit_hard[OH_MAP_LSB+:MAX_BLOCKS] | exit_zero[OH_MAP_LSB+:MAX_BLOCKS]
                                : frame_map_q;
    frame_deliver = frame_start ? exit_tag.deliver : frame_deliver_q;
    base          = frame_start ? '0 : base_q;
    info_cols     = NUM_COLS - int'(frame_rows) - GROUP_COLS * int'(exit_phase);
    cols          = (info_cols < 0) ? 0 : (info_cols > GROUP_COLS) ? GROUP_COLS : info_cols;
    span          = SPAN_W'(cols * Z);
    base_next     = base + BASE_W'(span);

    // Bit 0 of block b is frame bit 512 + 1024 b and its bit 1023 is 1023 later
    first_at       = 10'(BLOCK_FIRST - base);
    last_at        = 10'(LAST_BIT - base);
    first_here     = word && BASE_W'(first_at) < BASE_W'(span);
    last_here      = word && BASE_W'(last_at) < BASE_W'(span) && base + BASE_W'(last_at) >= LAST_BIT;
    first_block    = BLOCK_IDX_W'((base + BASE_W'(first_at) - BLOCK_FIRST) >> 10);
    last_block     = BLOCK_IDX_W'((base + BASE_W'(last_at) - LAST_BIT) >> 10);
    first_selected = frame_deliver && first_block < frame_slots && frame_map[first_block];
    last_selected  = frame_deliver && last_block < frame_slots && frame_map[last_block];
  end

  logic rst_q;
  logic [4:0] word_seq_q;
  logic       word_slot_end_q;
  logic       rst_q2;

  always @(posedge clk) begin
    init_q  <= 1'b0;
    rst_q   <= rst;
    rst_q2  <= rst_q;
    word_seq_q      <= u_ohp.word_seq;
    word_slot_end_q <= u_ohp.word_slot_end;
    word_q  <= word;
    phase_q <= exit_phase;
    tag_q   <= exit_tag;
    quiet_q <= rst || clear || (quiet_q && !word);
    if (rst || clear) begin
      in_frame_q <= 1'b0;
    end else if (word) begin
      in_frame_q      <= 1'b1;
      frame_rows_q    <= frame_rows;
      frame_slots_q   <= frame_slots;
      frame_map_q     <= frame_map;
      frame_deliver_q <= frame_deliver;
      base_q          <= base_next;
    end
  end

  // Information bits of a frame up to the end of the word at pos, phase
  function automatic logic [BASE_W-1:0] frame_bits(logic [2:0] frame_rows, logic running,
                                                   logic [POS_W-1:0] pos, logic [PHASE_W-1:0] phase);
    logic [BASE_W-1:0] position_bits;
    logic [BASE_W-1:0] word_bits;
    logic [BASE_W-1:0] frame_all;
    if (frame_rows == 3'(MIN_ROWS)) begin
      position_bits = BASE_W'(pos) * BASE_W'((NUM_COLS - MIN_ROWS) * Z);
      frame_all     = BASE_W'(POS_PER_FRAME * (NUM_COLS - MIN_ROWS) * Z);
      word_bits     = (phase == 3'd5) ? BASE_W'((NUM_COLS - MIN_ROWS) * Z)
                                      : BASE_W'(phase + 1'b1) * BASE_W'(GROUP_COLS * Z);
    end else begin
      position_bits = BASE_W'(pos) * BASE_W'((NUM_COLS - MAX_ROWS) * Z);
      frame_all     = BASE_W'(POS_PER_FRAME * (NUM_COLS - MAX_ROWS) * Z);
      word_bits     = (phase >= 3'd4) ? BASE_W'((NUM_COLS - MAX_ROWS) * Z)
                                      : BASE_W'(phase + 1'b1) * BASE_W'(GROUP_COLS * Z);
    end
    return running ? position_bits + word_bits : frame_all;
  endfunction

  // A position takes at least 7 (3 N_PROC + 4) slots through the window, 42
  // cycles at N_PROC = 1, and the timer can only jump as the first word of a
  // lock enters, so the exit stays empty that long after a jump, a reset or
  // a clear.
  localparam int CALM_CYCLES = NUM_PHASES * 7;

  logic [5:0] calm_q;
  logic       stepped;

  assign stepped = exit_phase == ((int'(phase_q) == LAST_PHASE) ? '0 : phase_q + 1'b1);

  always @(posedge clk) begin
    if (rst || clear || !stepped) calm_q <= '0;
    else if (int'(calm_q) < CALM_CYCLES) calm_q <= calm_q + 1'b1;
  end

  function automatic logic follows(pos_tag_t prev, pos_tag_t next);
    if (int'(prev.pos) == POS_PER_FRAME - 1)
      return next.pos == '0 && next.frame_idx == prev.frame_idx + 1'b1;
    return next.pos == prev.pos + 1'b1 && next.frame_idx == prev.frame_idx
        && next.slot == prev.slot && next.deliver == prev.deliver;
  endfunction

  // ==========================================================================
  // Window exit rules
  // ==========================================================================
  // These follow the window proof. The slot timer steps once a cycle and can
  // only jump while the window is empty after a reset or a loss of lock.
  // Positions leave whole and in frame order, and a run of positions always
  // starts at position 0. The exit tags are already clear when the clear
  // reaches the deframer. PRIMED keeps the first frame after a gap from being
  // delivered. Bounded runs leave it off, so that they reach a delivered
  // frame sooner and check a wider case.
  always_comb begin
    if (init_q) assume (rst);
    assume (exit_valid == exit_tag.valid);
    assume (int'(exit_phase) < NUM_PHASES);
    for (int s = 0; s < 2; s++) assume (rows[s] == 3'(MIN_ROWS) || rows[s] == 3'(MAX_ROWS));
    if (exit_valid) assume (int'(exit_tag.pos) < POS_PER_FRAME);
    if (clear) assume (!exit_valid);
    if (!init_q && !rst && !quiet_q) assume (stepped);
    if (word) assume (int'(calm_q) == CALM_CYCLES && stepped);
    if (word && (!word_q || quiet_q)) assume (exit_phase == '0 && exit_tag.pos == '0);
    if (word_q && !rst && !clear) begin
      if (int'(phase_q) != LAST_PHASE) assume (exit_valid && exit_tag == tag_q);
      else if (int'(tag_q.pos) != POS_PER_FRAME - 1) assume (exit_valid && follows(tag_q, exit_tag));
      else if (exit_valid) assume (follows(tag_q, exit_tag));
    end
    if (word && !frame_start) assume (rows[exit_tag.slot] == frame_rows_q);
    if (PRIMED && frame_start && exit_tag.deliver) assume (word_q);
  end

  // ==========================================================================
  // Selected blocks and the watched block
  // ==========================================================================
  // Selected blocks are counted as their last bit leaves the window. Bit 0 of
  // a block is 1 in the watched block only. Once the syndrome and CRC results
  // are out of the cone of the properties, the deframer moves payload bits
  // without reading them, so the watched block stands for every block.
  logic [QUEUE_W:0]      selected_q;
  logic [QUEUE_W:0]      left_q;
  logic                  watch_picked_q = 1'b0;
  logic                  watch_selected_q;
  logic                  watch_open_q = 1'b0;
  logic                  watch_done_q = 1'b0;
  logic                  watch_dropped_q = 1'b0;
  logic                  watch_left_q = 1'b0;
  logic [BLOCK_IDX_W-1:0] watch_block_q;
  logic [QUEUE_W:0]      watch_order_q;
  logic [4:0]            watch_seq_q;
  logic [PHASE_W-1:0]    watch_phase_q;
  logic [WAIT_W-1:0]     watch_wait_q;

  logic take;
  logic watch_last;
  logic watch_live;
  logic watch_out;

  assign take       = first_here && pick && !watch_picked_q;
  assign watch_last = watch_open_q && last_here && last_block == watch_block_q;
  assign watch_live = watch_picked_q && watch_selected_q && watch_done_q && !watch_dropped_q
                      && !watch_left_q;
  assign watch_out  = m_axis.tvalid && watch_live && left_q == watch_order_q;

  // Selected blocks that ended earlier in the same exit slot. A position of
  // fewer than CLIENT_W information bits never holds two block ends.
  localparam bit SHARED_SLOT = (NUM_COLS - MIN_ROWS) * Z > CLIENT_W;

  logic [1:0] slot_ended_q;
  logic [1:0] rank_now;
  logic [1:0] watch_rank_q;
  logic [1:0] watch_rank;

  assign rank_now   = (!SHARED_SLOT || exit_phase == '0) ? '0 : slot_ended_q;
  assign watch_rank = SHARED_SLOT ? watch_rank_q : '0;

  always @(posedge clk) begin
    if (rst || clear) slot_ended_q <= '0;
    else slot_ended_q <= rank_now + (last_here && last_selected);
    if (watch_last) watch_rank_q <= rank_now;
  end

  always_comb begin
    if (first_here) assume (exit_hard[first_at[SPAN_W-1:0]] == take);
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      selected_q <= '0;
      left_q     <= '0;
    end else begin
      selected_q <= selected_q + (last_here && last_selected);
      left_q     <= left_q + m_axis.tvalid;
    end

    if (take) begin
      watch_picked_q   <= 1'b1;
      watch_selected_q <= first_selected;
      watch_block_q    <= first_block;
      watch_open_q     <= 1'b1;
      watch_done_q     <= 1'b0;
      watch_dropped_q  <= 1'b0;
      watch_left_q     <= 1'b0;
    end else begin
      if (rst || clear || frame_start || watch_last) watch_open_q <= 1'b0;
      if (watch_last && !rst && !clear) begin
        watch_done_q  <= 1'b1;
        watch_order_q <= selected_q;
        watch_seq_q   <= u_ohp.seq;
        watch_phase_q <= exit_phase;
      end
      if ((rst || clear) && !watch_out) watch_dropped_q <= 1'b1;
      if (watch_out) watch_left_q <= 1'b1;
    end
    watch_wait_q <= (watch_live && !watch_out) ? watch_wait_q + 1'b1 : '0;
  end

  // ==========================================================================
  // Order, once and in time
  // ==========================================================================
  // The n-th block to leave after a reset or a clear is the n-th selected
  // block. It leaves within LEAVE_BOUND cycles of its last bit, and exactly
  // SLOT_END_DELAY cycles after the last cycle of that bit's exit slot, one
  // cycle later for each selected block that ended earlier in that slot.
  logic checking;

  assign checking = !init_q && !rst;

  always @(posedge clk) begin
    if (checking) begin
      block_selected : assert (!m_axis.tvalid || left_q != selected_q);
      block_in_order : assert (!m_axis.tvalid || m_axis.tdata[0] == (watch_live && left_q == watch_order_q));
      block_in_time : assert (!watch_live || int'(watch_wait_q) < LEAVE_BOUND);
      block_slot_time :
      assert (!watch_out || int'(watch_wait_q) + 1 + int'(watch_phase_q) - LAST_PHASE
                            == SLOT_END_DELAY + int'(watch_rank));
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================
  // Invariants of the deframer, proved with the properties so that induction
  // closes in three steps. Queue entries are numbered as selected blocks.
  localparam int UNIT = (Z % 32 == 0) ? 32 : (Z % 16 == 0) ? 16 : (Z % 8 == 0) ? 8 : 1;
  localparam int HIST_SLOTS = 8;

  logic [QUEUE_W:0]       selected_d1;
  logic [QUEUE_W:0]       selected_d2;
  logic                   in_frame_d1;
  logic                   in_frame_d2;
  logic [BLOCK_IDX_W-1:0] frame_slots_d1;
  logic [ MAX_BLOCKS-1:0] frame_map_d1;
  logic                   frame_deliver_d1;
  logic [     BASE_W-1:0] base_d1;
  logic                   watch_open_d1;
  logic                   watch_open_d2;
  logic                   word_d1;
  logic                   take_q;
  logic [QUEUE_W:0]       used;

  always @(posedge clk) begin
    if (rst || clear) begin
      selected_d1   <= '0;
      selected_d2   <= '0;
      in_frame_d1   <= 1'b0;
      in_frame_d2   <= 1'b0;
      watch_open_d1 <= 1'b0;
      watch_open_d2 <= 1'b0;
    end else begin
      selected_d1   <= selected_q;
      selected_d2   <= selected_d1;
      in_frame_d1   <= in_frame_q;
      in_frame_d2   <= in_frame_d1;
      watch_open_d1 <= watch_open_q;
      watch_open_d2 <= watch_open_d1;
    end
    frame_slots_d1   <= frame_slots_q;
    frame_map_d1     <= frame_map_q;
    frame_deliver_d1 <= frame_deliver_q;
    base_d1          <= base_q;
    word_d1          <= word_q;
    take_q           <= take;
  end

  assign used = u_ohp.u_asm.write_ptr - u_ohp.u_asm.read_ptr;

  // Valid exit slots in a row, up to the last one that ended
  logic [2:0] valid_run_q;
  logic       finished_q;
  logic [4:0] finished_seq_q;
  logic [BASE_W-1:0] finished_end_q;

  // Slot and end bit of a selected block that finished in the current slot
  always @(posedge clk) begin
    if (rst || clear) finished_q <= 1'b0;
    else if (last_here && last_selected) begin
      finished_q     <= 1'b1;
      finished_seq_q <= u_ohp.seq;
      finished_end_q <= base + BASE_W'(last_at);
    end else if (exit_phase == '0) begin
      finished_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst || clear) valid_run_q <= '0;
    else if (int'(exit_phase) == LAST_PHASE) begin
      if (!word) valid_run_q <= '0;
      else if (valid_run_q != 3'd7) valid_run_q <= valid_run_q + 1'b1;
    end
  end

  // Slot history, bit k for the slot k + 1 before the current one
  logic [HIST_SLOTS-1:0] valid_hist_q;
  logic [           2:0] hist_run;
  logic [           4:0] newest_judged;

  always @(posedge clk) begin
    if (rst || clear) valid_hist_q <= '0;
    else if (int'(exit_phase) == LAST_PHASE) valid_hist_q <= {valid_hist_q[HIST_SLOTS-2:0], word};
  end

  always_comb begin
    hist_run = 3'd7;
    for (int k = 6; k >= 0; k--) if (!valid_hist_q[k]) hist_run = 3'(k);
    newest_judged = 5'(HIST_SLOTS - 1);
    for (int k = HIST_SLOTS - 1; k >= 4; k--) if (valid_hist_q[k]) newest_judged = 5'(k);
  end

  // History bits of the slots after the one that is age slots old
  function automatic logic [HIST_SLOTS-1:0] hist_after(logic [4:0] age);
    logic [HIST_SLOTS-1:0] mask;
    mask = '0;
    for (int k = 0; k < HIST_SLOTS; k++) if (k + 1 < int'(age)) mask[k] = 1'b1;
    return mask;
  endfunction

  // Cycles since the records last shifted
  int since_shift;

  assign since_shift = (int'(phase_q) + 2) % NUM_PHASES;

  // Newest queued block and the block in the push stage
  logic [4:0] newest_seq;
  logic [4:0] pushed_seq;

  assign newest_seq = u_ohp.u_asm.records[QUEUE_W'(u_ohp.u_asm.write_ptr[QUEUE_W-1:0] - 1'b1)].seq_last;
  assign pushed_seq = u_ohp.u_asm.push ? u_ohp.u_asm.shift_record.seq_last : newest_seq;

  // Information columns of the word register
  int word_cols_now;

  always_comb begin
    word_cols_now = NUM_COLS - int'(frame_rows_q) - GROUP_COLS * int'(phase_q);
    if (word_cols_now < 0) word_cols_now = 0;
    if (word_cols_now > GROUP_COLS) word_cols_now = GROUP_COLS;
  end

  // Bit 0 of a starting block in the word register and the shift stage
  logic word_start_bit;
  logic shift_start_bit;
  int   start_index;

  always_comb begin
    start_index    = CLIENT_W - int'(u_ohp.u_asm.fill_before) * UNIT;
    word_start_bit = 1'b0;
    if (u_ohp.u_asm.emit) begin
      if (start_index < WORD_BITS) word_start_bit = u_ohp.word_info[start_index];
    end else if (u_ohp.u_asm.fill_before == '0) begin
      word_start_bit = u_ohp.word_info[0];
    end
    shift_start_bit = u_ohp.u_asm.shift_emit ? u_ohp.u_asm.shifted[CLIENT_W]
                    : (!u_ohp.u_asm.shift_clear && u_ohp.u_asm.partial[0]) || u_ohp.u_asm.shifted[0];
  end

  always @(posedge clk) begin
    if (!init_q) begin
      // Counts, pointers and the watched block
      lemma_write : assert (u_ohp.u_asm.write_ptr == selected_d2);
      lemma_push : assert (selected_d1 == u_ohp.u_asm.write_ptr + u_ohp.u_asm.push);
      lemma_keep : assert (selected_q == selected_d1 + u_ohp.u_asm.keep);
      lemma_read : assert (u_ohp.u_asm.read_ptr == left_q + u_ohp.u_asm.tvalid);
      lemma_used : assert (int'(used) <= QUEUE_MAX);
      lemma_count : assert (int'((QUEUE_W + 1)'(selected_q - left_q)) <= QUEUE_MAX + 2);
      lemma_order :
      assert (!watch_live
              || (QUEUE_W + 1)'(watch_order_q - left_q) < (QUEUE_W + 1)'(selected_q - left_q));
      lemma_watch :
      assert ((!watch_open_q || (watch_picked_q && !watch_done_q && !watch_left_q && !watch_dropped_q))
              && (!watch_left_q || watch_done_q) && (!watch_done_q || watch_picked_q));
      lemma_open_picked : assert (!(watch_open_d1 || watch_open_d2) || watch_picked_q);
      lemma_open :
      assert (!watch_open_q || (in_frame_q
              && watch_selected_q == (frame_deliver_q && watch_block_q < frame_slots_q
                                      && frame_map_q[watch_block_q])
              && base_q > BLOCK_FIRST + BASE_W'({watch_block_q, 10'd0})
              && base_q <= LAST_BIT + BASE_W'({watch_block_q, 10'd0})));
      if (watch_live && !rst) begin
        lemma_watch_wait :
        assert (int'(watch_wait_q) == NUM_PHASES * int'(5'(u_ohp.seq - watch_seq_q))
                + int'(exit_phase) - int'(watch_phase_q) - 1);
      end

      // Frame state and its copies
      if (in_frame_q) begin
        lemma_frame_rows :
        assert ((frame_rows_q == 3'(MIN_ROWS) || frame_rows_q == 3'(MAX_ROWS))
                && frame_slots_q == ((frame_rows_q == 3'(MIN_ROWS)) ? BLOCK_IDX_W'(SLOTS_R3)
                                                                   : BLOCK_IDX_W'(SLOTS_R4)));
        lemma_base : assert (base_q == frame_bits(frame_rows_q, word_q, tag_q.pos, phase_q));
      end
      if (!word_q) begin
        lemma_held :
        assert (in_frame_q == in_frame_d1 && selected_q == selected_d1
                && watch_open_q == watch_open_d1 && frame_slots_q == frame_slots_d1
                && frame_map_q == frame_map_d1 && frame_deliver_q == frame_deliver_d1
                && base_q == base_d1);
      end
      if (!word_d1) begin
        lemma_held_d1 :
        assert (in_frame_d1 == in_frame_d2 && selected_d1 == selected_d2
                && watch_open_d1 == watch_open_d2);
      end
      lemma_quiet_frame : assert (quiet_q != in_frame_q && (!in_frame_q || int'(calm_q) == CALM_CYCLES));
      if (quiet_q) begin
        lemma_quiet :
        assert (!in_frame_q && u_ohp.u_asm.write_ptr == '0 && u_ohp.u_asm.read_ptr == '0
                && selected_q == '0 && left_q == '0 && !m_axis.tvalid
                && !finished_q && !watch_open_q && valid_run_q == '0 && valid_hist_q == '0
                && !u_ohp.u_asm.any_done && !u_ohp.verdict_valid
                && !(u_ohp.pending_valid && u_ohp.pending_tag.valid)
                && !(u_ohp.previous.valid && u_ohp.previous.tag.valid)
                && !(u_ohp.older.valid && u_ohp.older.tag.valid)
                && !(u_ohp.oldest.valid && u_ohp.oldest.tag.valid));
      end
      if (rst_q || rst_q2) begin
        lemma_after_reset :
        assert (u_ohp.u_asm.write_ptr == '0 && u_ohp.u_asm.read_ptr == '0 && !u_ohp.pending_valid
                && u_ohp.seq <= 5'd1 && !in_frame_q);
      end
      if (finished_q) begin
        lemma_finished_seq :
        assert (finished_seq_q == u_ohp.seq
                || (finished_seq_q + 5'd1 == u_ohp.seq && int'(phase_q) == LAST_PHASE));
      end
      if (finished_q && finished_seq_q == u_ohp.seq && in_frame_q) begin
        lemma_finished :
        assert (word_q && int'(phase_q) != LAST_PHASE && base_q > finished_end_q
                && finished_end_q >= LAST_BIT && finished_end_q[9:0] == LAST_BIT[9:0]
                && finished_end_q + BASE_W'(GROUP_COLS * Z)
                   >= frame_bits(frame_rows_q, 1'b1, tag_q.pos, '0));
      end

      // Word register
      lemma_word :
      assert (u_ohp.word_valid == word_q && (rst_q
              || u_ohp.word_seq == u_ohp.seq - (u_ohp.word_slot_end ? 5'd1 : 5'd0)));
      if (!rst_q && !rst_q2) begin
        lemma_word_seq : assert (word_seq_q == u_ohp.word_seq - (word_slot_end_q ? 5'd1 : 5'd0));
      end
      if (u_ohp.word_valid) begin
        lemma_word_reg :
        assert (u_ohp.word_tag == tag_q && u_ohp.word_first == (phase_q == '0)
                && int'(u_ohp.word_cols) == word_cols_now);
        lemma_word_bit : assert (word_start_bit == take_q);
        if (phase_q == '0 && tag_q.pos == '0) begin
          lemma_word_frame :
          assert (u_ohp.word_map == frame_map_q && u_ohp.word_blocks == frame_slots_q);
        end
      end

      // Assembly
      lemma_fill_range : assert (int'(u_ohp.u_asm.fill) < CLIENT_W / UNIT);
      if (in_frame_d1) begin
        lemma_map : assert (u_ohp.u_asm.map == frame_map_d1);
        lemma_blocks : assert (u_ohp.u_asm.blocks == frame_slots_d1);
        lemma_deliver : assert (u_ohp.u_asm.frame_ok == frame_deliver_d1);
        lemma_fill :
        assert (BASE_W'(u_ohp.u_asm.block_count) * BASE_W'(CLIENT_W)
                + BASE_W'(u_ohp.u_asm.fill) * BASE_W'(UNIT) == base_d1 + BASE_W'(OH_BITS));
      end else begin
        lemma_idle : assert (u_ohp.u_asm.fill == '0 && u_ohp.u_asm.block_count == '0
                             && !u_ohp.u_asm.frame_ok);
      end
      if (u_ohp.u_asm.keep) begin
        lemma_keep_finished : assert (finished_q && finished_seq_q == u_ohp.word_seq);
      end
      if (u_ohp.u_asm.shift_valid) begin
        lemma_shift_word : assert (word_d1 && (phase_q == '0 || word_q));
        lemma_shift_bit : assert (shift_start_bit == watch_open_d1);
      end
      lemma_shift_seq : assert (u_ohp.u_asm.shift_record.seq_last == word_seq_q);
      if (in_frame_d2) lemma_partial : assert (u_ohp.u_asm.partial[0] == watch_open_d2);

      // Watched block on its way into the queue
      if (watch_live && u_ohp.u_asm.keep
          && watch_order_q == u_ohp.u_asm.write_ptr + u_ohp.u_asm.push) begin
        lemma_watch_keep : assert (u_ohp.word_seq == watch_seq_q);
      end
      if (watch_live && u_ohp.u_asm.push && watch_order_q == u_ohp.u_asm.write_ptr) begin
        lemma_watch_push :
        assert (u_ohp.u_asm.shift_record.seq_last == watch_seq_q && u_ohp.u_asm.merged[0]);
      end
      if (u_ohp.u_asm.push && !(watch_live && watch_order_q == u_ohp.u_asm.write_ptr)) begin
        lemma_other_push : assert (!u_ohp.u_asm.merged[0]);
      end

      // Blocks end in later and later positions
      if (u_ohp.u_asm.push && used != '0) begin
        lemma_push_order :
        assert (5'(u_ohp.u_asm.shift_record.seq_last - newest_seq) >= 5'd1
                && 5'(u_ohp.u_asm.shift_record.seq_last - newest_seq) <= 5'd4);
      end
      if (u_ohp.u_asm.keep && (used != '0 || u_ohp.u_asm.push)) begin
        lemma_keep_order :
        assert (5'(u_ohp.word_seq - pushed_seq) >= 5'd1 && 5'(u_ohp.word_seq - pushed_seq) <= 5'd4);
      end

      // Slot end through the syndrome pipeline
      if (int'(calm_q) >= 1) lemma_end_1 : assert (u_ohp.word_slot_end == (int'(phase_q) == LAST_PHASE));
      if (int'(calm_q) >= 2) lemma_end_2 : assert (u_ohp.u_syn.coarse_ctl[3] == (phase_q == 3'd0));
      if (int'(calm_q) >= 3) lemma_end_3 : assert (u_ohp.u_syn.rotated_ctl[3] == (phase_q == 3'd1));
      if (int'(calm_q) >= 4) lemma_end_4 : assert (u_ohp.u_syn.syndrome_done == (phase_q == 3'd2));
      if (int'(calm_q) >= 5) lemma_end_5 : assert (u_ohp.syn_done == (phase_q == 3'd3));
      if (int'(calm_q) >= NUM_PHASES && stepped) begin
        lemma_slot_timing :
        assert (u_ohp.word_slot_end == (exit_phase == 3'd0)
                && u_ohp.u_syn.coarse_ctl[3] == (exit_phase == 3'd1)
                && u_ohp.u_syn.rotated_ctl[3] == (exit_phase == 3'd2)
                && u_ohp.u_syn.syndrome_done == (exit_phase == 3'd3)
                && u_ohp.syn_done == (exit_phase == 3'd4));
      end

      // Record chain, which refills one record a slot after a clear or a jump
      if (u_ohp.pending_valid) begin
        lemma_pending_seq :
        assert (u_ohp.pending_seq == u_ohp.seq - (u_ohp.word_slot_end ? 5'd2 : 5'd1));
      end
      if (int'(calm_q) >= ((int'(phase_q) == LAST_PHASE) ? NUM_PHASES + 1 : int'(phase_q) + 2)) begin
        lemma_pending_valid : assert (u_ohp.pending_valid);
      end
      if (int'(calm_q) >= since_shift + NUM_PHASES) begin
        lemma_previous :
        assert (u_ohp.previous.valid
                && u_ohp.previous.seq == u_ohp.seq - ((since_shift == 0) ? 5'd1 : 5'd2));
      end
      if (int'(calm_q) >= since_shift + 2 * NUM_PHASES) begin
        lemma_older :
        assert (u_ohp.older.valid && u_ohp.older.seq == u_ohp.previous.seq - 5'd1);
      end
      if (int'(calm_q) >= since_shift + 3 * NUM_PHASES) begin
        lemma_oldest :
        assert (u_ohp.oldest.valid && u_ohp.oldest.seq == u_ohp.older.seq - 5'd1);
      end
      if (stepped && int'(calm_q) >= 4 * NUM_PHASES) begin
        lemma_chain_tags :
        assert ((int'(valid_run_q) < ((exit_phase == '0) ? 2 : 1) || u_ohp.pending_tag.valid)
                && (int'(valid_run_q) < ((int'(exit_phase) == LAST_PHASE) ? 1 : 2)
                    || u_ohp.previous.tag.valid)
                && (int'(valid_run_q) < ((int'(exit_phase) == LAST_PHASE) ? 2 : 3)
                    || u_ohp.older.tag.valid)
                && (int'(valid_run_q) < ((int'(exit_phase) == LAST_PHASE) ? 3 : 4)
                    || u_ohp.oldest.tag.valid));
        if (int'(calm_q) > 4 * NUM_PHASES) begin
          lemma_verdict_seq : assert (!u_ohp.verdict_valid || u_ohp.verdict_seq == u_ohp.seq - 5'd4);
        end
      end
      if (u_ohp.pending_valid) begin
        lemma_pending_tag :
        assert (u_ohp.pending_tag.valid == ((int'(phase_q) == LAST_PHASE) ? valid_hist_q[1] : valid_hist_q[0]));
      end
      if (u_ohp.previous.valid) begin
        lemma_previous_tag :
        assert (u_ohp.previous.tag.valid == ((phase_q == 3'd4) ? valid_hist_q[0] : valid_hist_q[1]));
      end
      if (u_ohp.older.valid) begin
        lemma_older_tag :
        assert (u_ohp.older.tag.valid == ((phase_q == 3'd4) ? valid_hist_q[1] : valid_hist_q[2]));
      end
      if (u_ohp.oldest.valid) begin
        lemma_oldest_tag :
        assert (u_ohp.oldest.tag.valid == ((phase_q == 3'd4) ? valid_hist_q[2] : valid_hist_q[3]));
      end

      // Verdicts against the slot history
      lemma_run_hist : assert (valid_run_q == hist_run);
      if (word_q) begin
        lemma_run : assert (int'(valid_run_q) >= ((int'(tag_q.pos) < 7) ? int'(tag_q.pos) : 7));
      end
      if (PRIMED && word_q && frame_deliver_q) lemma_deliver_hist : assert (&valid_hist_q);
      if (!rst_q) begin
        lemma_verdict_hist : assert (u_ohp.verdict_valid == (phase_q == 3'd4 && valid_hist_q[3]));
      end
      if (u_ohp.verdict_valid) lemma_verdict_hist_seq : assert (u_ohp.verdict_seq == u_ohp.seq - 5'd4);
      if (int'(valid_run_q) >= 5) begin
        lemma_done_fresh :
        assert (u_ohp.u_asm.any_done && u_ohp.u_asm.done_seq == u_ohp.seq - 5'd5);
      end
      // The newest judged position is the newest valid one at least five slots back
      if (|valid_hist_q[HIST_SLOTS-1:4]) begin
        lemma_done_hist :
        assert (u_ohp.u_asm.any_done && u_ohp.u_asm.done_seq == u_ohp.seq - 5'd1 - newest_judged);
      end
    end
  end

  // Queue entries
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    always @(posedge clk) begin
      if (!init_q && QUEUE_W'(QUEUE_W'(i) - u_ohp.u_asm.read_ptr[QUEUE_W-1:0]) < used) begin
        lemma_record : assert (5'(u_ohp.seq - u_ohp.u_asm.records[i].seq_last) <= 5'd5);
        lemma_record_slot :
        assert (u_ohp.u_asm.records[i].seq_last != u_ohp.seq
                || (finished_q && finished_seq_q == u_ohp.seq));
        lemma_record_judged :
        assert ((u_ohp.u_asm.any_done && 5'(u_ohp.u_asm.done_seq - u_ohp.u_asm.records[i].seq_last) <= 5'd3)
                || (u_ohp.verdict_valid && u_ohp.verdict_seq == u_ohp.u_asm.records[i].seq_last)
                || (u_ohp.oldest.seq == u_ohp.u_asm.records[i].seq_last && u_ohp.oldest.tag.valid)
                || (u_ohp.older.seq == u_ohp.u_asm.records[i].seq_last && u_ohp.older.tag.valid)
                || (u_ohp.previous.seq == u_ohp.u_asm.records[i].seq_last && u_ohp.previous.tag.valid)
                || (u_ohp.pending_seq == u_ohp.u_asm.records[i].seq_last && u_ohp.pending_tag.valid)
                || (u_ohp.word_seq == u_ohp.u_asm.records[i].seq_last && u_ohp.word_valid));
        // A delivered frame follows a whole valid frame
        if (PRIMED) begin
          lemma_record_hist :
          assert (&(valid_hist_q | hist_after(5'(u_ohp.seq - u_ohp.u_asm.records[i].seq_last))));
        end
        if (watch_live && watch_order_q[QUEUE_W-1:0] == QUEUE_W'(i)) begin
          lemma_watch_record : assert (u_ohp.u_asm.records[i].seq_last == watch_seq_q);
        end
        if (QUEUE_W'(QUEUE_W'(i + 1) - u_ohp.u_asm.read_ptr[QUEUE_W-1:0]) < used) begin
          lemma_record_order :
          assert (5'(u_ohp.u_asm.records[(i+1)%QUEUE_DEPTH].seq_last - u_ohp.u_asm.records[i].seq_last) >= 5'd1
                  && 5'(u_ohp.u_asm.records[(i+1)%QUEUE_DEPTH].seq_last - u_ohp.u_asm.records[i].seq_last) <= 5'd4);
        end
        lemma_entry :
        assert (u_ohp.u_asm.u_blocks.g_macros.g_row[0].g_col[0].g_32x46.u_macro.mem[i][0]
                == (watch_live && watch_order_q[QUEUE_W-1:0] == QUEUE_W'(i)));
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_q) begin
      watched_leaves : cover (watch_out);
      watched_dropped : cover (clear && watch_live);
      if (SHARED_SLOT) watched_leaves_later : cover (watch_out && watch_rank != '0);
    end
  end

endmodule
