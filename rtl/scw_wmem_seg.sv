// ============================================================================
// scw_wmem_seg.sv : three conveyor stages of one processor
// ============================================================================

module scw_wmem_seg
  import scw_pkg::*;
#(
    parameter int SEG = 0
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

    // Conveyor output
    output post_word_t               out_word,
    output post_word_t               exit_word,
    output pos_tag_t                 out_tag,
    output rb_desc_t                 out_desc,
    output logic       [ HIST_W-1:0] out_bin,
    output logic       [        1:0] busy,
    output logic       [PHASE_W-1:0] phase,

    // Read side of processor SEG
    output logic                      rd_valid,
    output logic       [ PHASE_W-1:0] rd_phase,
    output post_word_t [NUM_MATS-1:0] rd_post,
    output rb_desc_t                  rd_desc,

    // Write-back side of processor SEG-1, unused in segment 0
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       wb_valid,
    input logic        [ PHASE_W-1:0] wb_phase,
    input delta_word_t [NUM_MATS-1:0] wb_delta,
    input logic                       sat
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int STAGES = NUM_MATS;
  localparam int WB_PROC = SEG - 1;
  localparam logic [HIST_W-1:0] BIN_NONE = HIST_W'(N_PROC);

  // ==========================================================================
  // Local timer copy
  // ==========================================================================
  logic [NUM_PHASES-1:0] phase_hot;
  logic [NUM_PHASES-1:0] exit_hot;
  logic                  rec_move;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase     <= '0;
      phase_hot <= NUM_PHASES'(1);
    end else begin
      phase <= phase_lead;
      for (int k = 0; k < NUM_PHASES; k++) phase_hot[k] <= (int'(phase_lead) == k);
    end
  end

  // Word k+1 is final one cycle before it leaves the last stage
  assign exit_hot = {phase_hot[NUM_PHASES-2:0], phase_hot[NUM_PHASES-1]};
  assign rec_move = phase_hot[NUM_PHASES-1];

  // ==========================================================================
  // Posterior stages
  // ==========================================================================
  post_word_t                  stage_q[STAGES] [NUM_PHASES];
  post_word_t                  leave  [STAGES];
  logic       [NUM_PHASES-1:0] wb_hot;
  post_word_t                  wb_sum [STAGES];

  // Word leaving each stage at the current phase
  always_comb begin
    for (int m = 0; m < STAGES; m++) begin
      leave[m] = '0;
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (phase_hot[k]) leave[m] = leave[m] | stage_q[m][k];
      end
    end
  end

  if (SEG == 0) begin : g_no_wb
    assign wb_hot = '0;
    always_comb begin
      for (int m = 0; m < STAGES; m++) wb_sum[m] = '0;
    end
  end else begin : g_wb
    post_word_t wb_word[STAGES];

    always_comb begin
      for (int k = 0; k < NUM_PHASES; k++) wb_hot[k] = wb_valid && (int'(wb_phase) == k);
    end

    // Saturating add of the write-back
    always_comb begin
      for (int m = 0; m < STAGES; m++) begin
        wb_word[m] = '0;
        for (int k = 0; k < NUM_PHASES; k++) begin
          if (wb_hot[k]) wb_word[m] = wb_word[m] | stage_q[m][k];
        end
        for (int b = 0; b < WORD_BITS; b++) begin
          logic signed [POST_W:0] sum;
          sum = $signed({wb_word[m][b][POST_W-1], wb_word[m][b]}) +
              $signed({wb_delta[m][b][DELTA_W-1], wb_delta[m][b]});
          if (sum > (POST_W + 1)'(POST_MAX)) wb_sum[m][b] = post_t'(POST_MAX);
          else if (sum < -(POST_W + 1)'(POST_MAX)) wb_sum[m][b] = post_t'(-POST_MAX);
          else wb_sum[m][b] = post_t'(sum);
        end
      end
    end
  end

  // Move at the word's own phase, write-back four cycles after arrival
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (phase_hot[k]) stage_q[0][k] <= in_word;
      else if (wb_hot[k]) stage_q[0][k] <= wb_sum[0];
    end
    for (int m = 1; m < STAGES; m++) begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (phase_hot[k]) stage_q[m][k] <= stage_q[m-1][k];
        else if (wb_hot[k]) stage_q[m][k] <= wb_sum[m];
      end
    end
  end

  assign out_word = leave[STAGES-1];

  always_comb begin
    exit_word = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (exit_hot[k]) exit_word = exit_word | stage_q[STAGES-1][k];
    end
  end

  // ==========================================================================
  // Tags, descriptors and histogram bins
  // ==========================================================================
  pos_tag_t              tag_q  [STAGES];
  rb_desc_t              desc_q [STAGES];
  logic     [HIST_W-1:0] bin_q  [STAGES];
  logic     [HIST_W-1:0] bin_in;

  if (SEG == 0) begin : g_no_bin
    assign bin_in = in_bin;
  end else begin : g_bin
    logic counted;

    // First processor that found the row block satisfied, whether or not it
    // was below the iteration count
    assign counted = in_desc.valid && !in_desc.skip;
    assign bin_in  = (counted && sat && (in_bin == BIN_NONE)) ? HIST_W'(WB_PROC) : in_bin;
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      for (int m = 0; m < STAGES; m++) begin
        tag_q[m]  <= '0;
        desc_q[m] <= '0;
        bin_q[m]  <= BIN_NONE;
      end
    end else if (rec_move) begin
      tag_q[0]  <= in_tag;
      desc_q[0] <= in_desc;
      bin_q[0]  <= bin_in;
      for (int m = 1; m < STAGES; m++) begin
        tag_q[m]  <= tag_q[m-1];
        desc_q[m] <= desc_q[m-1];
        bin_q[m]  <= bin_q[m-1];
      end
    end
  end

  assign out_tag  = tag_q[STAGES-1];
  assign out_desc = desc_q[STAGES-1];
  assign out_bin  = bin_q[STAGES-1];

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

  always_comb begin
    for (int m = 0; m < STAGES; m++) rd_post[m] = leave[m];
  end

endmodule
