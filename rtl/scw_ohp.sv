// ============================================================================
// scw_ohp.sv : deframer and overhead processor
// ============================================================================

module scw_ohp
  import scw_pkg::*, scw_frame_pkg::*;
(
    input logic            clk,
    input logic            rst,
          scw_cfg_if.unit  cfg,
          scw_exit_if.sink exitp,
          scw_arm_if.ohp   arm,
          scw_axis_if.src  m_axis,
          scw_rxctl_if.ohp rxctl,
          scw_event_if.ohp ev
);

  localparam int SEQ_W = 5;
  localparam int SLOT_CNT_W = 4;
  localparam int TRUST_W = 2;
  localparam logic [MEM_W-1:0] MEMORY_M3 = MEM_W'(MAX_MEMORY);
  localparam logic [SLOT_CNT_W-1:0] ARM_LEAD_ENDS = SLOT_CNT_W'(ARM_DELAY_SLOTS - 2);
  localparam logic [COL_W-1:0] ALL_COLS = COL_W'(NUM_COLS);
  localparam logic [COL_W-1:0] WORD_COLS = COL_W'(GROUP_COLS);
  localparam logic [2:0] ROWS_R3 = 3'(MIN_ROWS);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(NUM_PHASES - 1);
  localparam logic [BLOCK_IDX_W-1:0] BLOCKS_R4 =
      BLOCK_IDX_W'((POS_PER_FRAME * (NUM_COLS - 4) * Z - OH_BITS) / CLIENT_W);
  localparam logic [BLOCK_IDX_W-1:0] BLOCKS_R3 =
      BLOCK_IDX_W'((POS_PER_FRAME * (NUM_COLS - 3) * Z - OH_BITS) / CLIENT_W);

  logic flush;

  assign flush = arm.clear;

  // --------------------------------------------------------------------------
  // Exit slot and position count
  // --------------------------------------------------------------------------
  // Every exit slot counts, valid or not, so that a position is judged three
  // slots after it leaves whatever follows it.
  logic                  slot_end;
  logic [SLOT_CNT_W-1:0] slot_count;
  logic [     SEQ_W-1:0] seq;

  assign slot_end = exitp.phase == PHASE_LAST;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_count <= '0;
      seq        <= '0;
    end else if (slot_end) begin
      slot_count <= slot_count + 1'b1;
      seq        <= seq + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Exit word register
  // --------------------------------------------------------------------------
  logic                           word_valid;
  logic                           word_first;
  logic                           word_last;
  logic                           word_slot_first;
  logic                           word_slot_end;
  pos_tag_t                       word_tag;
  logic                           word_checked;
  logic                           word_mask_b1;
  logic                           word_mask_b2;
  logic                           word_mask_b3;
  group_lanes_t                   word_lanes;
  logic         [  WORD_BITS-1:0] word_hard;
  logic         [  WORD_BITS-1:0] word_info;
  logic         [            2:0] word_cols;
  logic                           word_zero;
  logic         [      SEQ_W-1:0] word_seq;
  logic         [ SLOT_CNT_W-1:0] word_slot_count;
  logic         [BLOCK_IDX_W-1:0] word_blocks;
  logic         [ MAX_BLOCKS-1:0] word_map;

  always_ff @(posedge clk) begin
    logic [2:0] rows;
    logic [COL_W-1:0] info_cols;
    logic [COL_W-1:0] first_col;
    logic [2:0] cols;
    logic [WORD_BITS-1:0] info_mask;
    group_lanes_t lanes;
    rows  = cfg.prof[exitp.tag.slot].rows;
    lanes = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (exitp.phase == PHASE_W'(unsigned'(k))) lanes = cfg.prof[exitp.tag.slot].lanes[k];
    end
    info_cols = ALL_COLS - COL_W'(rows);
    first_col = {exitp.phase, 2'b00};
    if (info_cols <= first_col) begin
      cols = '0;
    end else if (info_cols - first_col >= WORD_COLS) begin
      cols = 3'(GROUP_COLS);
    end else begin
      cols = 3'(info_cols - first_col);
    end
    for (int a = 0; a < GROUP_COLS; a++) info_mask[a*Z+:Z] = {Z{3'(unsigned'(a)) < cols}};

    word_tag        <= exitp.tag;
    word_checked    <= exitp.desc.valid && !exitp.desc.skip;
    word_mask_b1    <= exitp.desc.mask_b1;
    word_mask_b2    <= exitp.desc.mask_b2;
    // A memory-2 row block has no B3 edges, whatever its descriptor says.
    word_mask_b3    <= exitp.desc.mask_b3 || exitp.tag.memory != MEMORY_M3;
    word_lanes      <= lanes;
    word_hard       <= exitp.hard;
    word_info       <= exitp.hard & info_mask;
    word_cols       <= cols;
    word_zero       <= |(exitp.zero & info_mask);
    word_seq        <= seq;
    word_slot_count <= slot_end ? slot_count + 1'b1 : slot_count;
    word_blocks     <= (rows == ROWS_R3) ? BLOCKS_R3 : BLOCKS_R4;
    // An erased map bit selects its slot. A trusted overhead has no zero bit.
    word_map        <= exitp.hard[OH_MAP_LSB+:MAX_BLOCKS] | exitp.zero[OH_MAP_LSB+:MAX_BLOCKS];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      word_valid      <= 1'b0;
      word_first      <= 1'b0;
      word_last       <= 1'b0;
      word_slot_first <= 1'b0;
      word_slot_end   <= 1'b0;
    end else begin
      word_valid      <= exitp.valid;
      word_first      <= exitp.valid && exitp.phase == '0;
      word_last       <= exitp.valid && slot_end;
      word_slot_first <= exitp.phase == '0;
      word_slot_end   <= slot_end;
    end
  end

  // --------------------------------------------------------------------------
  // Syndromes and CRC
  // --------------------------------------------------------------------------
  logic syn_done;
  logic syn_nonzero;
  logic crc_ok;

  scw_ohp_syn u_syn (
      .clk       (clk),
      .rst       (rst),
      .word_valid(word_valid),
      .word_first(word_first),
      .word_last (word_last),
      .slot_end  (word_slot_end),
      .lanes     (word_lanes),
      .hard      (word_hard),
      .mask_b1   (word_mask_b1),
      .mask_b2   (word_mask_b2),
      .mask_b3   (word_mask_b3),
      .done      (syn_done),
      .nonzero   (syn_nonzero)
  );

  scw_ohp_crc u_crc (
      .clk       (clk),
      .rst       (rst),
      .word_valid(word_valid),
      .word_first(word_first),
      .word_last (word_last),
      .pos       (word_tag.pos),
      .memory    (word_tag.memory),
      .info_cols (word_cols),
      .hard      (word_info),
      .crc_ok    (crc_ok)
  );

  // --------------------------------------------------------------------------
  // Position records
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    pos_tag_t              tag;
    logic                  zero;
    logic                  fail;
    logic                  cover1;
    logic                  cover2;
    logic                  cover3;
    logic [SEQ_W-1:0]      seq;
    logic [SLOT_CNT_W-1:0] slot_count;
  } pos_record_t;

  logic                      position_zero;
  logic                      pending_valid;
  pos_tag_t                  pending_tag;
  logic                      pending_zero;
  logic     [     SEQ_W-1:0] pending_seq;
  logic     [SLOT_CNT_W-1:0] pending_slot_count;
  logic                      pending_checked;
  logic                      pending_mask_b1;
  logic                      pending_mask_b2;
  logic                      pending_mask_b3;

  // An invalid slot leaves a record too. Its row block is not checked, so it
  // covers nothing.
  always_ff @(posedge clk) begin
    position_zero <= word_zero || (!word_slot_first && position_zero);
    if (word_slot_end) begin
      pending_tag        <= word_tag;
      pending_zero       <= word_zero || (!word_slot_first && position_zero);
      pending_seq        <= word_seq;
      pending_slot_count <= word_slot_count;
      pending_checked    <= word_checked;
      pending_mask_b1    <= word_mask_b1;
      pending_mask_b2    <= word_mask_b2;
      pending_mask_b3    <= word_mask_b3;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      pending_valid <= 1'b0;
    end else if (word_slot_end) begin
      pending_valid <= 1'b1;
    end
  end

  // Row block t closes as position t leaves and judges positions t to t-3.
  // Records shift whole, although the older ones need only some fields.
  pos_record_t current;
  /* verilator lint_off UNUSEDSIGNAL */
  pos_record_t previous;
  pos_record_t older;
  pos_record_t oldest;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic checked;
    checked            = pending_checked && syn_nonzero;
    current.valid      = pending_valid;
    current.tag        = pending_tag;
    current.zero       = pending_zero;
    current.fail       = checked;
    current.cover1     = checked && !pending_mask_b1;
    current.cover2     = checked && !pending_mask_b2;
    current.cover3     = checked && !pending_mask_b3;
    current.seq        = pending_seq;
    current.slot_count = pending_slot_count;
  end

  always_ff @(posedge clk) begin
    if (syn_done) begin
      previous <= current;
      older    <= previous;
      oldest   <= older;
    end
    if (rst || flush) begin
      previous.valid <= 1'b0;
      older.valid    <= 1'b0;
      oldest.valid   <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  // In a last frame of memory M positions 12-2M to 11-M are judged by the
  // CRC and the row blocks up to 11-M, which leaves out the termination.
  logic               verdict_valid;
  logic               verdict_uncorrectable;
  logic [  SEQ_W-1:0] verdict_seq;
  logic               verdict_trust;
  logic [TRUST_W-1:0] verdict_frame_idx;
  logic               exit_step;
  logic               judge;
  logic               uncorrectable;

  always_comb begin
    logic [POS_W-1:0] crc_last;
    logic [POS_W-1:0] distance;
    logic             crc_position;
    logic             last_frame;
    exit_step = syn_done && oldest.valid && older.valid && previous.valid && current.valid;
    judge = exit_step && oldest.tag.valid;

    // Distance from the judged position to the last CRC position
    crc_last = crc_last_pos(oldest.tag.memory);
    distance = crc_last - oldest.tag.pos;
    crc_position = oldest.tag.pos <= crc_last && distance < POS_W'(oldest.tag.memory);
    case (distance)
      POS_W'(0): last_frame = older.tag.term;
      POS_W'(1): last_frame = previous.tag.term;
      default:   last_frame = current.tag.term;
    endcase
    last_frame &= crc_position;

    uncorrectable = oldest.zero || oldest.fail;
    if (last_frame) begin
      uncorrectable |= !crc_ok || (distance != '0 && older.cover1) ||
          (distance > POS_W'(1) && previous.cover2);
    end else begin
      uncorrectable |= older.cover1 || previous.cover2 || current.cover3;
    end
  end

  always_ff @(posedge clk) begin
    verdict_seq       <= oldest.seq;
    verdict_frame_idx <= oldest.tag.frame_idx[TRUST_W-1:0];
    verdict_trust     <= oldest.tag.pos == '0;
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      verdict_valid         <= 1'b0;
      verdict_uncorrectable <= 1'b0;
      rxctl.uncorrectable   <= 1'b0;
      ev.uncorr_pos         <= 1'b0;
    end else begin
      verdict_valid         <= judge;
      verdict_uncorrectable <= uncorrectable;
      rxctl.uncorrectable   <= judge && uncorrectable && oldest.tag.deliver;
      ev.uncorr_pos         <= judge && uncorrectable && oldest.tag.deliver;
    end
  end

  // --------------------------------------------------------------------------
  // Overhead
  // --------------------------------------------------------------------------
  logic                  frame_start;
  logic                  oh_announce;
  logic                  oh_slot;
  logic [OH_COUNT_W-1:0] oh_count;

  assign frame_start = word_valid && word_first && word_tag.pos == '0;

  always_ff @(posedge clk) begin
    if (frame_start) begin
      oh_announce <= word_hard[OH_ANN_VALID_BIT];
      oh_slot     <= word_hard[OH_ANN_SLOT_BIT];
      oh_count    <= word_hard[OH_COUNT_LSB+:OH_COUNT_W];
    end
  end

  // --------------------------------------------------------------------------
  // Vote
  // --------------------------------------------------------------------------
  // Position 3 of the voting frame is the current record when position 0 is
  // judged. Its slot count already includes its own exit slot. Every frame
  // that entered reaches the vote, also an invalid one, so that no pair
  // outlives its target. Exit slots that no frame entered pass only while the
  // vote is still clear from the flush or reset before them.
  logic                   announce;
  logic                   announce_slot;
  logic [FRAME_IDX_W-1:0] announce_frame;
  logic [ SLOT_CNT_W-1:0] announce_end;
  logic                   reached;
  logic [FRAME_IDX_W-1:0] reached_frame;

  always_ff @(posedge clk) begin
    announce_slot  <= oh_slot;
    announce_frame <= oldest.tag.frame_idx + oh_count;
    announce_end   <= current.slot_count + ARM_LEAD_ENDS;
    reached_frame  <= oldest.tag.frame_idx;
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      announce <= 1'b0;
      reached  <= 1'b0;
    end else begin
      announce <= judge && oldest.tag.pos == '0 && !uncorrectable && oh_announce &&
          oldest.tag.deliver;
      reached <= exit_step && oldest.tag.pos == '0;
    end
  end

  logic       vote_arm;
  logic [1:0] vote_hold;

  scw_ohp_vote #(
      .SLOT_CNT_W(SLOT_CNT_W)
  ) u_vote (
      .clk          (clk),
      .rst          (rst),
      .clear        (flush),
      .announce     (announce),
      .target_slot  (announce_slot),
      .target_frame (announce_frame),
      .reached      (reached),
      .reached_frame(reached_frame),
      .arm_slot_end (announce_end),
      .slot_end     (slot_end),
      .slot_count   (slot_count),
      .arm          (vote_arm),
      .arm_slot     (arm.slot),
      .arm_frame_idx(arm.frame_idx),
      .hold         (vote_hold)
  );

  // The window control drops its arm at the flush and the clear reaches the
  // vote one cycle later, so the arm and hold of that cycle are masked here.
  assign arm.arm           = vote_arm && !flush;
  assign rxctl.arm_pending = flush ? 2'b00 : vote_hold;

  // --------------------------------------------------------------------------
  // Client blocks
  // --------------------------------------------------------------------------
  logic block_valid;
  logic block_marked;

  scw_ohp_asm #(
      .SEQ_W  (SEQ_W),
      .TRUST_W(TRUST_W)
  ) u_asm (
      .clk                  (clk),
      .rst                  (rst),
      .flush                (flush),
      .word_valid           (word_valid),
      .frame_start          (frame_start),
      .deliver              (word_tag.valid && word_tag.deliver),
      .term                 (word_tag.term),
      .frame_idx            (word_tag.frame_idx[TRUST_W-1:0]),
      .seq                  (word_seq),
      .info_cols            (word_cols),
      .info                 (word_info),
      .valid_map            (word_map),
      .num_blocks           (word_blocks),
      .verdict_valid        (verdict_valid),
      .verdict_seq          (verdict_seq),
      .verdict_uncorrectable(verdict_uncorrectable),
      .verdict_trust        (verdict_trust),
      .verdict_frame_idx    (verdict_frame_idx),
      .tdata                (m_axis.tdata),
      .tvalid               (block_valid),
      .tuser                (block_marked)
  );

  // No block is offered in the first reset cycle either
  assign m_axis.tvalid = block_valid && !rst;
  assign m_axis.tuser  = block_marked && !rst;
  assign ev.rx_block   = m_axis.tvalid;
  assign ev.rx_marked  = m_axis.tuser;

  // Channel signs, histogram bins and update counts are counted by the
  // window exit itself.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_exit;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_exit = (^exitp.chan_sign) ^ (^exitp.hist_bin) ^ (^exitp.updates) ^ m_axis.tready;

endmodule
