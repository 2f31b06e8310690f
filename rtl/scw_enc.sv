// ============================================================================
// scw_enc.sv : coupled-chain encoder, one position per slot
// ============================================================================

module scw_enc
  import scw_pkg::*;
(
    input logic             clk,
    input logic             rst,
          scw_cfg_if.unit   cfg,
          scw_txword_if.dst in,
          scw_txword_if.src out
);

  localparam int LATENCY = 9;
  localparam int DELAY_DEPTH = 8;
  localparam int DELAY_PTR_W = $clog2(DELAY_DEPTH);
  localparam int ACCS = MAX_MEMORY + 1;
  localparam int FB_LANES = GROUP_COLS * (MAX_COL_EDGES - 1);
  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int LAST_POS = POS_PER_FRAME - 1;

  typedef struct packed {
    logic               valid;
    logic [PHASE_W-1:0] phase;
    logic [POS_W-1:0]   pos;
    logic               slot;
    logic               chain_start;
    logic               term;
  } tag_t;

  typedef struct packed {
    logic               valid;
    logic [PHASE_W-1:0] phase;
    logic [POS_W-1:0]   pos;
    logic               chain_start;
    logic               term;
  } stage_t;

  logic path_rst;
  tag_t in_tag;

  assign path_rst = rst || !cfg.tx_en;
  assign in_tag   = '{in.valid, in.phase, in.pos, in.slot, in.chain_start, in.term};

  // --------------------------------------------------------------------------
  // Chain profile
  // --------------------------------------------------------------------------
  // The tables are copied as a chain starts. The last positions of a chain
  // are still being encoded after the commit that releases their slot, and
  // the copy keeps them safe from a reload of that slot.
  logic        [2:0] chain_rows;
  lane_table_t       chain_lanes;

  always_ff @(posedge clk) begin
    if (in.valid && in.chain_start && in.phase == '0) begin
      chain_rows  <= cfg.prof[in.slot].rows;
      chain_lanes <= cfg.prof[in.slot].lanes;
    end
  end

  // --------------------------------------------------------------------------
  // Input stage
  // --------------------------------------------------------------------------
  // Row blocks are counted modulo 4, which is all the accumulators need.
  logic   [          1:0] row_block;
  stage_t                 s1_tag;
  logic   [WORD_BITS-1:0] s1_data;

  always_ff @(posedge clk) begin
    if (path_rst) begin
      row_block    <= '0;
      s1_tag.valid <= 1'b0;
    end else begin
      s1_tag.valid <= in.valid;
      if (in.valid && in.phase == '0) begin
        row_block <= in.chain_start ? 2'd0 : row_block + 2'd1;
      end
    end
    s1_tag.phase       <= in.phase;
    s1_tag.pos         <= in.pos;
    s1_tag.chain_start <= in.chain_start;
    s1_tag.term        <= in.term;
    s1_data            <= in.data;
  end

  // --------------------------------------------------------------------------
  // Information shifters
  // --------------------------------------------------------------------------
  group_lanes_t                        s1_lanes;
  stage_t                              s2_tag;
  logic         [      1:0]            s2_row_block;
  logic         [LANES-1:0]            s2_en;
  logic         [LANES-1:0][      1:0] s2_acc;
  logic         [LANES-1:0][ROW_W-1:0] s2_row;
  logic         [LANES-1:0][    Z-1:0] s2_data;

  group_lanes_t [      3:0]            low_lanes;
  group_lanes_t [      1:0]            high_lanes;

  // Phases 6 and 7 come with no valid word. They read phases 4 and 5, so
  // that the read stays within the table whatever the unreset tag holds.
  assign low_lanes  = chain_lanes[3:0];
  assign high_lanes = chain_lanes[5:4];
  assign s1_lanes   = s1_tag.phase[2] ? high_lanes[s1_tag.phase[0]] : low_lanes[s1_tag.phase[1:0]];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    lane_t         lane;
    logic  [Z-1:0] rotated;
    logic  [  1:0] target;

    assign lane   = s1_lanes[l];
    assign target = row_block + lane.mat;

    scw_enc_rot u_rot (
        .din  (s1_data[(l/MAX_COL_EDGES)*Z+:Z]),
        .shift(lane.shift),
        .dout (rotated)
    );

    always_ff @(posedge clk) begin
      if (path_rst) begin
        s2_en[l] <= 1'b0;
      end else begin
        s2_en[l] <= s1_tag.valid && lane.valid;
      end
      s2_acc[l]  <= target;
      s2_row[l]  <= lane.row;
      s2_data[l] <= rotated;
    end
  end

  always_ff @(posedge clk) begin
    if (path_rst) begin
      s2_tag.valid <= 1'b0;
    end else begin
      s2_tag.valid <= s1_tag.valid;
    end
    s2_tag.phase       <= s1_tag.phase;
    s2_tag.pos         <= s1_tag.pos;
    s2_tag.chain_start <= s1_tag.chain_start;
    s2_tag.term        <= s1_tag.term;
    s2_row_block       <= row_block;
  end

  // --------------------------------------------------------------------------
  // Parity tables of the position
  // --------------------------------------------------------------------------
  group_lanes_t parity_lanes;
  logic [2:0] parity_rows;

  always_ff @(posedge clk) begin
    if (s1_tag.valid && s1_tag.phase == PHASE_W'(LAST_PHASE)) begin
      parity_lanes <= s1_lanes;
      parity_rows  <= chain_rows;
    end
  end

  // --------------------------------------------------------------------------
  // Solve stage tags
  // --------------------------------------------------------------------------
  logic               s3_valid;
  logic [PHASE_W-1:0] s3_phase;
  logic [  POS_W-1:0] s3_pos;
  logic               s3_term;
  logic [        1:0] solve_block;
  logic               solve_go;
  logic [        1:0] feedback_room;

  always_ff @(posedge clk) begin
    if (path_rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_tag.valid;
    end
    s3_phase    <= s2_tag.phase;
    s3_pos      <= s2_tag.pos;
    s3_term     <= s2_tag.term;
    solve_block <= s2_row_block;
  end

  assign solve_go = s3_valid && s3_phase == PHASE_W'(LAST_PHASE);

  // Row blocks after the position, up to the last of the frame
  assign feedback_room = (s3_pos >= POS_W'(LAST_POS - MAX_MEMORY + 1)) ?
      2'(LAST_POS - int'(s3_pos)) : 2'(MAX_MEMORY);

  // --------------------------------------------------------------------------
  // Row-block accumulators
  // --------------------------------------------------------------------------
  // Accumulator i holds the row block whose number is i modulo 4. The solve
  // reads its accumulator in the same cycle as the B3 edges of the next
  // position start to land there, so the clear and those edges share one
  // update. A memory-2 chain has no B3 edges and leaves that set clear.
  logic [    ACCS-1:0][MAX_ROWS-1:0][Z-1:0] acc;
  logic [    ACCS-1:0][MAX_ROWS-1:0][Z-1:0] acc_next;
  logic                                     clear_all;
  logic [FB_LANES-1:0]                      fb_en;
  logic [FB_LANES-1:0][         1:0]        fb_acc;
  logic [FB_LANES-1:0][   ROW_W-1:0]        fb_row;
  logic [FB_LANES-1:0][       Z-1:0]        fb_data;
  logic [MAX_ROWS-1:0][       Z-1:0]        solve_sums;

  assign clear_all = s2_tag.valid && s2_tag.chain_start && s2_tag.phase == '0;

  always_comb begin
    for (int i = 0; i < ACCS; i++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        if (clear_all || (solve_go && int'(solve_block) == i)) begin
          acc_next[i][j] = '0;
        end else begin
          acc_next[i][j] = acc[i][j];
        end
        for (int l = 0; l < LANES; l++) begin
          if (s2_en[l] && int'(s2_acc[l]) == i && int'(s2_row[l]) == j) begin
            acc_next[i][j] = acc_next[i][j] ^ s2_data[l];
          end
        end
        for (int f = 0; f < FB_LANES; f++) begin
          if (fb_en[f] && int'(fb_acc[f]) == i && int'(fb_row[f]) == j) begin
            acc_next[i][j] = acc_next[i][j] ^ fb_data[f];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    acc <= acc_next;
  end

  assign solve_sums = acc[solve_block];

  // --------------------------------------------------------------------------
  // Parity solve
  // --------------------------------------------------------------------------
  logic [GROUP_COLS-1:0][Z-1:0] parity;
  logic [GROUP_COLS-1:0]        parity_cols;

  scw_enc_solve u_solve (
      .clk          (clk),
      .rst          (path_rst),
      .prepare      (s2_tag.valid && s2_tag.phase == PHASE_W'(LAST_PHASE)),
      .go           (solve_go),
      .rows         (parity_rows),
      .lanes        (parity_lanes),
      .sums         (solve_sums),
      .row_block    (solve_block),
      .term         (s3_term),
      .feedback_room(feedback_room),
      .parity       (parity),
      .parity_cols  (parity_cols),
      .fb_en        (fb_en),
      .fb_acc       (fb_acc),
      .fb_row       (fb_row),
      .fb_data      (fb_data)
  );

  // --------------------------------------------------------------------------
  // Word delay
  // --------------------------------------------------------------------------
  logic [DELAY_PTR_W-1:0] delay_wptr;
  logic [WORD_BITS-1:0] delay_rdata;
  tag_t [LATENCY-2:0] tag_pipe;

  always_ff @(posedge clk) begin
    if (path_rst) begin
      delay_wptr <= '0;
      for (int k = 0; k < LATENCY - 1; k++) tag_pipe[k].valid <= 1'b0;
    end else begin
      delay_wptr <= delay_wptr + 1'b1;
      tag_pipe[0].valid <= in_tag.valid;
      for (int k = 1; k < LATENCY - 1; k++) tag_pipe[k].valid <= tag_pipe[k-1].valid;
    end
    tag_pipe[0].phase       <= in_tag.phase;
    tag_pipe[0].pos         <= in_tag.pos;
    tag_pipe[0].slot        <= in_tag.slot;
    tag_pipe[0].chain_start <= in_tag.chain_start;
    tag_pipe[0].term        <= in_tag.term;
    for (int k = 1; k < LATENCY - 1; k++) begin
      tag_pipe[k].phase       <= tag_pipe[k-1].phase;
      tag_pipe[k].pos         <= tag_pipe[k-1].pos;
      tag_pipe[k].slot        <= tag_pipe[k-1].slot;
      tag_pipe[k].chain_start <= tag_pipe[k-1].chain_start;
      tag_pipe[k].term        <= tag_pipe[k-1].term;
    end
  end

  // A word written in cycle c is read back in cycle c + LATENCY - 2.
  scw_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(WORD_BITS)
  ) u_delay (
      .clk  (clk),
      .we   (in.valid),
      .waddr(delay_wptr),
      .wdata(in.data),
      .re   (1'b1),
      .raddr(delay_wptr - DELAY_PTR_W'(LATENCY - 2)),
      .rdata(delay_rdata)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  tag_t                 out_tag;
  logic [WORD_BITS-1:0] out_data;
  logic                 merge;

  assign merge = tag_pipe[LATENCY-2].phase == PHASE_W'(LAST_PHASE);

  always_ff @(posedge clk) begin
    if (path_rst) begin
      out_tag.valid <= 1'b0;
    end else begin
      out_tag.valid <= tag_pipe[LATENCY-2].valid;
    end
    out_tag.phase       <= tag_pipe[LATENCY-2].phase;
    out_tag.pos         <= tag_pipe[LATENCY-2].pos;
    out_tag.slot        <= tag_pipe[LATENCY-2].slot;
    out_tag.chain_start <= tag_pipe[LATENCY-2].chain_start;
    out_tag.term        <= tag_pipe[LATENCY-2].term;
    for (int col = 0; col < GROUP_COLS; col++) begin
      out_data[col*Z+:Z] <= (merge && parity_cols[col]) ? parity[col] : delay_rdata[col*Z+:Z];
    end
  end

  assign out.valid       = out_tag.valid;
  assign out.data        = out_data;
  assign out.phase       = out_tag.phase;
  assign out.pos         = out_tag.pos;
  assign out.slot        = out_tag.slot;
  assign out.chain_start = out_tag.chain_start;
  assign out.term        = out_tag.term;

endmodule
