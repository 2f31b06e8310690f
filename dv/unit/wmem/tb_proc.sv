// ============================================================================
// tb_proc.sv : behavioural check processor for the window testbench
// ============================================================================

module tb_proc
  import scw_pkg::*;
  import tb_wmem_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    input logic clk,
    input logic rst,

    // Testbench position index of the row block read in this slot
    input int row_block,

    // Memory side
    input  logic                       rd_valid,
    input  logic        [ PHASE_W-1:0] rd_phase,
    /* verilator lint_off UNUSEDSIGNAL */
    input  post_word_t  [NUM_MATS-1:0] rd_post,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_desc_t                   rd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       wb_valid,
    output logic        [ PHASE_W-1:0] wb_phase,
    output delta_word_t [NUM_MATS-1:0] wb_delta,
    output logic                       sat
);

  localparam int PIPE = 2 * NUM_PHASES + WB_LAG;

  typedef struct {
    logic update;
    int   key;
  } result_t;

  logic                  pipe_update [PIPE];
  int                    pipe_key    [PIPE];
  logic    [PHASE_W-1:0] pipe_phase  [PIPE];
  result_t               result      [   4];
  logic                  result_valid[   4];
  int                    local_slot;
  int                    slot_now;
  int                    key_q;
  logic                  update_now;
  int                    key_now;

  // Update rule of the specification, with the stop taken from the row
  // block's own satisfied flag
  assign update_now = rd_valid && rd_desc.valid && !rd_desc.skip && !rd_desc.stop &&
                      (ITER_W'(PROC_INDEX) < rd_desc.iters) &&
                      !(rd_desc.early_stop && rd_desc.prev_sat && sat_value(PROC_INDEX, key_now));
  assign key_now = (rd_phase == '0) ? row_block : key_q;
  assign slot_now = (rd_phase == '0) ? local_slot + 1 : local_slot;

  // Read side: one slot per phase 0, results kept for two slots
  always_ff @(posedge clk) begin
    if (rst) begin
      local_slot <= 0;
      key_q      <= -1;
      for (int j = 0; j < 4; j++) result_valid[j] <= 1'b0;
      for (int j = 0; j < PIPE; j++) pipe_update[j] <= 1'b0;
    end else begin
      if (rd_phase == '0) begin
        local_slot                     <= local_slot + 1;
        key_q                          <= row_block;
        result[2'(local_slot+1)]       <= '{update: update_now, key: row_block};
        result_valid[2'(local_slot+1)] <= 1'b1;
      end
      pipe_update[0] <= update_now;
      for (int j = 1; j < PIPE; j++) pipe_update[j] <= pipe_update[j-1];
    end
    pipe_key[0]   <= key_now;
    pipe_phase[0] <= rd_phase;
    for (int j = 1; j < PIPE; j++) begin
      pipe_key[j]   <= pipe_key[j-1];
      pipe_phase[j] <= pipe_phase[j-1];
    end
  end

  // Write-back 16 cycles after the read, garbage deltas when not valid
  always_comb begin
    wb_valid = pipe_update[PIPE-1];
    wb_phase = pipe_phase[PIPE-1];
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int b = 0; b < WORD_BITS; b++) begin
        if (pipe_update[PIPE-1]) begin
          wb_delta[m][b] =
              delta_t'(delta_value(PROC_INDEX, pipe_key[PIPE-1], m, int'(pipe_phase[PIPE-1]), b));
        end else begin
          wb_delta[m][b] = delta_t'(mix(PROC_INDEX, m, b, 999) % 200 - 100);
        end
      end
    end
  end

  // Satisfied flag of the row block two slots back. It is driven also
  // where the processor did not read, which the window must mask.
  always_comb begin
    result_t held;
    held = result[2'(slot_now+2)];
    if (!result_valid[2'(slot_now+2)]) held = '{update: 1'b0, key: -1};
    sat = sat_value(PROC_INDEX, held.key);
  end


endmodule
