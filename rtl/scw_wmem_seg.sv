// ============================================================================
// scw_wmem_seg.sv : conveyor stages of one processor
// ============================================================================

module scw_wmem_seg
  import scw_pkg::*;
#(
    parameter  int SEG     = 0,
    localparam int SPACING = 3
) (
    input logic clk,
    input logic rst,

    // Timer and control
    input logic [PHASE_W-1:0] phase_lead,
    input logic               flush,

    // Conveyor input from the previous segment or the entry
    input post_word_t              in_word,
    input pos_tag_t                in_tag,
    input rb_desc_t                in_desc,
    input logic       [HIST_W-1:0] in_bin,
    input logic       [ UPD_W-1:0] in_updates,

    // Conveyor output, the exit word in the last segment
    output post_word_t               out_word,
    output pos_tag_t                 out_tag,
    output rb_desc_t                 out_desc,
    output logic       [ HIST_W-1:0] out_bin,
    output logic       [  UPD_W-1:0] out_updates,
    output logic       [        1:0] busy,
    output logic       [PHASE_W-1:0] phase,

    // Read cells of processor SEG, whose first also serves processor SEG-1
    output logic                     rd_valid,
    output logic       [PHASE_W-1:0] rd_phase,
    output post_word_t [SPACING-1:0] rd_post,
    output rb_desc_t                 rd_desc,

    // Write-back side of processor SEG-1, unused in segment 0
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       wb_valid,
    input logic        [ PHASE_W-1:0] wb_phase,
    input delta_word_t [NUM_MATS-1:0] wb_delta,
    input logic                       sat,

    // B3 write-back of processor SEG-2, used from segment 2 on
    input logic                      b3_valid,
    input logic        [PHASE_W-1:0] b3_phase,
    input delta_word_t               b3_delta
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam bit LAST = (SEG == N_PROC);
  localparam bit SHARED_TAP = (SEG >= 2);
  localparam int WB_PROC = SEG - 1;
  localparam int STAGES = LAST ? NUM_MATS : SPACING;
  localparam int CELLS = LAST ? (STAGES - 1) * NUM_PHASES + WB_LAG + 1 : STAGES * NUM_PHASES;
  localparam logic [HIST_W-1:0] BIN_NONE = HIST_W'(N_PROC);

  // ==========================================================================
  // Local timer copy
  // ==========================================================================
  logic rec_move;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase    <= '0;
      rec_move <= 1'b0;
    end else begin
      phase    <= phase_lead;
      rec_move <= (int'(phase_lead) == NUM_PHASES - 1);
    end
  end

  // ==========================================================================
  // Posterior conveyor
  // ==========================================================================
  // Every cell moves every cycle. Stage m is cells 6m to 6m+5, so reads and
  // write-backs fall on fixed cells and need no select.
  post_word_t cell_q[ CELLS];
  post_word_t cell_d[ CELLS];
  post_word_t wb_sum[STAGES];

  if (SEG == 0) begin : g_no_wb
    always_comb begin
      for (int m = 0; m < STAGES; m++) wb_sum[m] = cell_q[m*NUM_PHASES+WB_LAG-1];
    end
  end else begin : g_wb
    // Saturating add of the write-back. Stage 0 from segment 2 on also takes
    // the B3 delta of processor SEG-2, and both deltas are added in full
    // precision before the one limit, as the schedule rule requires.
    localparam int SUM_W = POST_W + 2;

    always_comb begin
      for (int m = 0; m < STAGES; m++) begin
        for (int b = 0; b < WORD_BITS; b++) begin
          logic signed [SUM_W-1:0] sum;
          logic signed [SUM_W-1:0] own;
          logic signed [SUM_W-1:0] other;
          post_t                   word;
          word  = cell_q[m*NUM_PHASES+WB_LAG-1][b];
          own   = wb_valid ? SUM_W'(wb_delta[m][b]) : '0;
          other = (SHARED_TAP && m == 0 && b3_valid) ? SUM_W'(b3_delta[b]) : '0;
          sum   = SUM_W'(word) + own + other;
          if (sum > SUM_W'(POST_MAX)) wb_sum[m][b] = post_t'(POST_MAX);
          else if (sum < -SUM_W'(POST_MAX)) wb_sum[m][b] = post_t'(-POST_MAX);
          else wb_sum[m][b] = post_t'(sum);
        end
      end
    end
  end

  always_comb begin
    cell_d[0] = in_word;
    for (int c = 1; c < CELLS; c++) cell_d[c] = cell_q[c-1];
    for (int m = 0; m < STAGES; m++) cell_d[m*NUM_PHASES+WB_LAG] = wb_sum[m];
  end

  // Cell 0 of segment 0 is the entry register of the window control
  for (genvar c = 0; c < CELLS; c++) begin : g_conveyor
    if (SEG == 0 && c == 0) begin : g_entry
      assign cell_q[c] = in_word;
    end else begin : g_reg
      always_ff @(posedge clk) cell_q[c] <= cell_d[c];
    end
  end

  assign out_word = cell_q[CELLS-1];

  // ==========================================================================
  // Records
  // ==========================================================================
  pos_tag_t              tag_q    [STAGES];
  rb_desc_t              desc_q   [STAGES];
  logic     [HIST_W-1:0] bin_q    [STAGES];
  logic     [ UPD_W-1:0] updates_q[STAGES];
  rb_desc_t              desc_in;
  logic     [HIST_W-1:0] bin_in;
  logic     [ UPD_W-1:0] updates_in;

  if (SEG == 0) begin : g_entry_record
    assign desc_in    = in_desc;
    assign bin_in     = in_bin;
    assign updates_in = in_updates;
  end else begin : g_proc_record
    logic read;
    logic found;
    logic stopping;

    // Outcome of processor SEG-1 for the row block that leaves it now. The
    // satisfied flag is masked by the read rule, so an idle processor never
    // moves the bin or the flags whatever it drives.
    assign read     = in_desc.valid && !in_desc.skip && !in_desc.stop
                      && (ITER_W'(WB_PROC) < in_desc.iters);
    assign found    = read && sat;
    assign stopping = found && in_desc.early_stop && in_desc.prev_sat;

    always_comb begin
      desc_in          = in_desc;
      desc_in.prev_sat = found;
      desc_in.stop     = in_desc.stop || stopping;
    end

    assign bin_in     = (found && (in_bin == BIN_NONE)) ? HIST_W'(WB_PROC) : in_bin;
    assign updates_in = in_updates + UPD_W'(read && !stopping);
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      for (int m = 0; m < STAGES; m++) begin
        tag_q[m]     <= '0;
        desc_q[m]    <= '0;
        bin_q[m]     <= BIN_NONE;
        updates_q[m] <= '0;
      end
    end else if (rec_move) begin
      tag_q[0]     <= in_tag;
      desc_q[0]    <= desc_in;
      bin_q[0]     <= bin_in;
      updates_q[0] <= updates_in;
      for (int m = 1; m < STAGES; m++) begin
        tag_q[m]     <= tag_q[m-1];
        desc_q[m]    <= desc_q[m-1];
        bin_q[m]     <= bin_q[m-1];
        updates_q[m] <= updates_q[m-1];
      end
    end
  end

  assign out_tag     = tag_q[STAGES-1];
  assign out_desc    = desc_q[STAGES-1];
  assign out_bin     = bin_q[STAGES-1];
  assign out_updates = updates_q[STAGES-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        busy[s] <= 1'b0;
        for (int m = 0; m < STAGES; m++) begin
          if (tag_q[m].valid && (int'(tag_q[m].slot) == s)) busy[s] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Processor read side
  // ==========================================================================
  assign rd_valid = desc_q[0].valid;
  assign rd_phase = phase;
  assign rd_desc  = desc_q[0];

  for (genvar m = 0; m < SPACING; m++) begin : g_read
    assign rd_post[m] = cell_q[m*NUM_PHASES+NUM_PHASES-1];
  end

endmodule
