// ============================================================================
// scw_wmem.sv : posterior conveyor, channel sign store and exit
// ============================================================================

module scw_wmem
  import scw_pkg::*;
(
    input logic clk,
    input logic rst,

    scw_entry_if.mem entry,

    // Processor read side
    output logic                      rd_valid[N_PROC],
    output logic       [ PHASE_W-1:0] rd_phase[N_PROC],
    output post_word_t [NUM_MATS-1:0] rd_post [N_PROC],
    output rb_desc_t                  rd_desc [N_PROC],

    // Processor write-back side
    input logic                       wb_valid[N_PROC],
    input logic        [ PHASE_W-1:0] wb_phase[N_PROC],
    input delta_word_t [NUM_MATS-1:0] wb_delta[N_PROC],
    input logic                       sat     [N_PROC],

    scw_exit_if.mem    exitp,
    scw_event_if.exitp ev_exit
);

  localparam int SEGS = N_PROC + 1;
  localparam int SPACING = 3;
  localparam int CHAN_DEPTH = NUM_PHASES * N_STAGES;
  localparam int CHAN_ADDR_W = $clog2(CHAN_DEPTH);
  localparam int CHUNK = 32;
  localparam int CHUNKS = (WORD_BITS + CHUNK - 1) / CHUNK;
  localparam int CHUNK_CNT_W = $clog2(CHUNK + 1);
  localparam int WORD_CNT_W = $clog2(WORD_BITS + 1);
  localparam int POS_CNT_W = $clog2(POS_BITS + 1);
  localparam int EXIT_MARGIN = 5 * NUM_PHASES;
  localparam int MARGIN_W = $clog2(EXIT_MARGIN + 1);

  // ==========================================================================
  // Segment chain
  // ==========================================================================
  post_word_t                 seg_word    [SEGS];
  pos_tag_t                   seg_tag     [SEGS];
  rb_desc_t                   seg_desc    [SEGS];
  logic        [  HIST_W-1:0] seg_bin     [SEGS];
  logic        [   UPD_W-1:0] seg_updates [SEGS];
  logic        [         1:0] seg_busy    [SEGS];
  logic        [ PHASE_W-1:0] seg_phase   [SEGS];

  // Read cells per segment, the last segment serves only the B3 read
  logic                       seg_rd_valid[SEGS];
  logic        [ PHASE_W-1:0] seg_rd_phase[SEGS];
  post_word_t  [ SPACING-1:0] seg_rd_post [SEGS];
  rb_desc_t                   seg_rd_desc [SEGS];

  // Write-back ports per segment, segment j takes processor j-1 and the
  // B3 delta of processor j-2
  logic                       seg_wb_valid[SEGS];
  logic        [ PHASE_W-1:0] seg_wb_phase[SEGS];
  delta_word_t [NUM_MATS-1:0] seg_wb_delta[SEGS];
  logic                       seg_sat     [SEGS];
  logic                       seg_b3_valid[SEGS];
  logic        [ PHASE_W-1:0] seg_b3_phase[SEGS];
  delta_word_t                seg_b3_delta[SEGS];

  // Segment 0 takes no write-back, the wide ties are zero fills
  /* verilator lint_off WIDTHCONCAT */
  assign seg_wb_valid[0] = 1'b0;
  assign seg_wb_phase[0] = '0;
  assign seg_wb_delta[0] = '0;
  assign seg_sat[0]      = 1'b0;
  for (genvar j = 0; j < 2 && j < SEGS; j++) begin : g_no_b3
    assign seg_b3_valid[j] = 1'b0;
    assign seg_b3_phase[j] = '0;
    assign seg_b3_delta[j] = '0;
  end
  /* verilator lint_on WIDTHCONCAT */

  // Processor i reads B0 to B2 in its own segment and B3 from the first read
  // cell of the next one, the same cell that processor i+1 reads as B0.
  for (genvar i = 0; i < N_PROC; i++) begin : g_proc_ports
    assign rd_valid[i] = seg_rd_valid[i];
    assign rd_phase[i] = seg_rd_phase[i];
    assign rd_desc[i]  = seg_rd_desc[i];
    for (genvar m = 0; m < SPACING; m++) begin : g_own
      assign rd_post[i][m] = seg_rd_post[i][m];
    end
    assign rd_post[i][SPACING] = seg_rd_post[i+1][0];
    assign seg_wb_valid[i+1]   = wb_valid[i];
    assign seg_wb_phase[i+1]   = wb_phase[i];
    assign seg_wb_delta[i+1]   = wb_delta[i];
    assign seg_sat[i+1]        = sat[i];
    if (i + 2 < SEGS) begin : g_b3
      assign seg_b3_valid[i+2] = wb_valid[i];
      assign seg_b3_phase[i+2] = wb_phase[i];
      assign seg_b3_delta[i+2] = wb_delta[i][SPACING];
    end
  end

  for (genvar j = 0; j < SEGS; j++) begin : g_seg
    post_word_t              in_word;
    pos_tag_t                in_tag;
    rb_desc_t                in_desc;
    logic       [HIST_W-1:0] in_bin;
    logic       [ UPD_W-1:0] in_updates;

    if (j == 0) begin : g_entry
      assign in_word    = entry.word;
      assign in_tag     = entry.tag;
      assign in_desc    = entry.desc;
      assign in_bin     = HIST_W'(N_PROC);
      assign in_updates = '0;
    end else begin : g_chain
      assign in_word    = seg_word[j-1];
      assign in_tag     = seg_tag[j-1];
      assign in_desc    = seg_desc[j-1];
      assign in_bin     = seg_bin[j-1];
      assign in_updates = seg_updates[j-1];
    end

    scw_wmem_seg #(
        .SEG(j)
    ) u_seg (
        .clk        (clk),
        .rst        (rst),
        .phase_lead (entry.phase_lead),
        .flush      (entry.flush),
        .in_word    (in_word),
        .in_tag     (in_tag),
        .in_desc    (in_desc),
        .in_bin     (in_bin),
        .in_updates (in_updates),
        .out_word   (seg_word[j]),
        .out_tag    (seg_tag[j]),
        .out_desc   (seg_desc[j]),
        .out_bin    (seg_bin[j]),
        .out_updates(seg_updates[j]),
        .busy       (seg_busy[j]),
        .phase      (seg_phase[j]),
        .rd_valid   (seg_rd_valid[j]),
        .rd_phase   (seg_rd_phase[j]),
        .rd_post    (seg_rd_post[j]),
        .rd_desc    (seg_rd_desc[j]),
        .wb_valid   (seg_wb_valid[j]),
        .wb_phase   (seg_wb_phase[j]),
        .wb_delta   (seg_wb_delta[j]),
        .sat        (seg_sat[j]),
        .b3_valid   (seg_b3_valid[j]),
        .b3_phase   (seg_b3_phase[j]),
        .b3_delta   (seg_b3_delta[j])
    );
  end

  // ==========================================================================
  // Exit word
  // ==========================================================================
  logic     [  PHASE_W-1:0] exit_phase;
  pos_tag_t                 exit_tag;
  rb_desc_t                 exit_desc;
  logic     [WORD_BITS-1:0] hard_q;
  logic     [WORD_BITS-1:0] zero_q;
  logic     [WORD_BITS-1:0] chan_sign;

  assign exit_phase = seg_phase[SEGS-1];
  assign exit_tag   = seg_tag[SEGS-1];
  assign exit_desc  = seg_desc[SEGS-1];

  always_ff @(posedge clk) begin
    for (int b = 0; b < WORD_BITS; b++) begin
      hard_q[b] <= (seg_word[SEGS-1][b] < 0);
      zero_q[b] <= (seg_word[SEGS-1][b] == '0);
    end
  end

  assign exitp.valid     = exit_tag.valid;
  assign exitp.phase     = exit_phase;
  assign exitp.tag       = exit_tag;
  assign exitp.desc      = exit_desc;
  assign exitp.hist_bin  = seg_bin[SEGS-1];
  assign exitp.updates   = seg_updates[SEGS-1];
  assign exitp.hard      = hard_q;
  assign exitp.zero      = zero_q;
  assign exitp.chan_sign = chan_sign;

  // ==========================================================================
  // Channel sign store
  // ==========================================================================
  // Written every cycle and read one entry ahead of the write pointer, so each
  // sign comes back exactly CHAN_DEPTH - 1 cycles later, one cycle before its
  // exit word, and the RAM never sees a read and a write of one address.
  logic [CHAN_ADDR_W-1:0] chan_waddr;
  logic [CHAN_ADDR_W-1:0] chan_raddr;

  always_ff @(posedge clk) begin
    if (rst) begin
      chan_waddr <= '0;
      chan_raddr <= CHAN_ADDR_W'(1);
    end else begin
      chan_waddr <= (int'(chan_waddr) == CHAN_DEPTH - 1) ? '0 : chan_waddr + 1'b1;
      chan_raddr <= (int'(chan_raddr) == CHAN_DEPTH - 1) ? '0 : chan_raddr + 1'b1;
    end
  end

  scw_ram_1r1w #(
      .DEPTH(CHAN_DEPTH),
      .WIDTH(WORD_BITS)
  ) u_chan_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(chan_waddr),
      .wdata(entry.chan_sign),
      .re   (1'b1),
      .raddr(chan_raddr),
      .rdata(chan_sign)
  );

  // ==========================================================================
  // Exit statistics
  // ==========================================================================
  // Counted once per position, at its last word, so that a counter snapshot
  // never splits a position.
  logic [  WORD_BITS-1:0] diff;
  logic [CHUNK_CNT_W-1:0] chunk_cnt_q   [CHUNKS];
  logic                   word_valid_q;
  logic                   word_first_q;
  logic                   word_last_q;
  logic                   row_valid_q;
  logic [     HIST_W-1:0] bin_q;
  logic [      UPD_W-1:0] updates_q;
  logic [ WORD_CNT_W-1:0] word_corr_qq;
  logic                   word_valid_qq;
  logic                   word_first_qq;
  logic                   word_last_qq;
  logic                   row_valid_qq;
  logic [     HIST_W-1:0] bin_qq;
  logic [      UPD_W-1:0] updates_qq;
  logic [  POS_CNT_W-1:0] pos_corr_q;
  logic                   pos_valid_q;
  logic                   hist_valid_q;
  logic [     HIST_W-1:0] hist_bin_q;
  logic [      UPD_W-1:0] hist_updates_q;
  logic [  POS_CNT_W-1:0] corr_sum;
  logic [   BITCNT_W-1:0] corr_q;

  assign diff = hard_q ^ chan_sign;

  // Popcount in two cycles, per chunk and then the sum
  always_ff @(posedge clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      logic [CHUNK_CNT_W-1:0] count;
      count = '0;
      for (int b = 0; b < CHUNK; b++) begin
        if (c * CHUNK + b < WORD_BITS) count = count + CHUNK_CNT_W'(diff[c*CHUNK+b]);
      end
      chunk_cnt_q[c] <= count;
    end
  end

  always_ff @(posedge clk) begin
    logic [WORD_CNT_W-1:0] total;
    total = '0;
    for (int c = 0; c < CHUNKS; c++) total = total + WORD_CNT_W'(chunk_cnt_q[c]);
    word_corr_qq <= total;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      word_valid_q  <= 1'b0;
      word_valid_qq <= 1'b0;
    end else begin
      word_valid_q  <= exit_tag.valid;
      word_valid_qq <= word_valid_q;
    end
    word_first_q  <= (exit_phase == '0);
    word_last_q   <= (int'(exit_phase) == NUM_PHASES - 1);
    row_valid_q   <= exit_desc.valid && !exit_desc.skip;
    bin_q         <= seg_bin[SEGS-1];
    updates_q     <= seg_updates[SEGS-1];
    word_first_qq <= word_first_q;
    word_last_qq  <= word_last_q;
    row_valid_qq  <= row_valid_q;
    bin_qq        <= bin_q;
    updates_qq    <= updates_q;
  end

  // Sum of the earlier words of the position
  always_ff @(posedge clk) begin
    if (word_valid_qq) pos_corr_q <= (word_first_qq ? '0 : pos_corr_q) + POS_CNT_W'(word_corr_qq);
  end

  assign corr_sum = (word_first_qq ? '0 : pos_corr_q) + POS_CNT_W'(word_corr_qq);

  always_ff @(posedge clk) begin
    if (rst) begin
      pos_valid_q  <= 1'b0;
      hist_valid_q <= 1'b0;
    end else begin
      pos_valid_q  <= word_valid_qq && word_last_qq;
      hist_valid_q <= word_valid_qq && word_last_qq && row_valid_qq;
    end
    hist_bin_q     <= bin_qq;
    hist_updates_q <= updates_qq;
    if (word_valid_qq && word_last_qq) corr_q <= corr_sum;
  end

  assign ev_exit.exit_valid = pos_valid_q;
  assign ev_exit.corr_bits  = pos_valid_q ? corr_q : '0;
  assign ev_exit.dec_bits   = pos_valid_q ? BITCNT_W'(POS_BITS) : '0;
  assign ev_exit.hist_valid = hist_valid_q;
  assign ev_exit.hist_bin   = hist_bin_q;
  assign ev_exit.updates    = hist_updates_q;

  // ==========================================================================
  // Slots in use
  // ==========================================================================
  // A slot stays busy for five slots after its last exit word, until the
  // last client block of that position has left the deframer.
  logic [MARGIN_W-1:0] margin_q [2];
  logic [         1:0] busy_any;

  always_ff @(posedge clk) begin
    if (rst) begin
      margin_q[0] <= '0;
      margin_q[1] <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (exit_tag.valid && (int'(exit_tag.slot) == s) && (int'(exit_phase) == NUM_PHASES - 1))
          margin_q[s] <= MARGIN_W'(EXIT_MARGIN);
        else if (margin_q[s] != '0) margin_q[s] <= margin_q[s] - 1'b1;
      end
    end
  end

  always_comb begin
    busy_any = '0;
    for (int j = 0; j < SEGS; j++) busy_any = busy_any | seg_busy[j];
  end

  assign entry.busy = busy_any | {margin_q[1] != '0, margin_q[0] != '0};

endmodule
