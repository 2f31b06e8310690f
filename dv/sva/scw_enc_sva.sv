// ============================================================================
// scw_enc_sva.sv : encoder word order, termination and latency checks
// ============================================================================

module scw_enc_sva
  import scw_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
    input logic                 in_valid,
    input logic [  PHASE_W-1:0] in_phase,
    input logic                 in_chain_start,
    input logic [    POS_W-1:0] in_pos,
    input logic                 in_term,
    input logic [WORD_BITS-1:0] in_data,
    input logic                 out_valid,
    input logic [  PHASE_W-1:0] out_phase,
    input logic                 solve_go,
    input logic [          3:0] solve_stage
);

  localparam int LATENCY = 9;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(NUM_PHASES - 1);

  // --------------------------------------------------------------------------
  // Input order
  // --------------------------------------------------------------------------
  // A position arrives as six words in consecutive cycles.
  a_phase_step :
  assert property (@(posedge clk) disable iff (rst)
      in_valid && in_phase != LAST_PHASE |=> in_valid && in_phase == $past(
      in_phase
  ) + 1'b1);

  a_phase_next :
  assert property (@(posedge clk) disable iff (rst)
      in_valid && in_phase == LAST_PHASE |=> !in_valid || in_phase == '0);

  a_phase_first :
  assert property (@(posedge clk) disable iff (rst) in_valid && !$past(
      in_valid
  ) |-> in_phase == '0 && in_chain_start);

  a_phase_range :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> in_phase <= LAST_PHASE);

  // --------------------------------------------------------------------------
  // Termination positions
  // --------------------------------------------------------------------------
  // They close the frame, and their words carry neither information nor
  // parity placeholders.
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(POS_PER_FRAME - 1);
  localparam logic [POS_W-1:0] FIRST_TERM_POS = POS_W'(POS_PER_FRAME - MAX_MEMORY);

  a_term_tail :
  assert property (@(posedge clk) disable iff (rst) in_valid && in_term |-> in_pos >= FIRST_TERM_POS);

  a_term_run :
  assert property (@(posedge clk) disable iff (rst)
      in_valid && in_term && in_phase == LAST_PHASE && in_pos != LAST_POS |=> in_valid && in_term);

  a_term_zero :
  assert property (@(posedge clk) disable iff (rst) in_valid && in_term |-> in_data == '0);

  c_term_memory_3 :
  cover property (@(posedge clk) disable iff (rst) in_valid && in_term && in_pos == FIRST_TERM_POS);

  // --------------------------------------------------------------------------
  // One solve per slot
  // --------------------------------------------------------------------------
  a_solve_free :
  assert property (@(posedge clk) disable iff (rst) solve_go |-> solve_stage[2:0] == '0);

  // --------------------------------------------------------------------------
  // Fixed latency
  // --------------------------------------------------------------------------
  logic [LATENCY-1:0] since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= '0;
    else since_reset <= {since_reset[LATENCY-2:0], 1'b1};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (rst) since_reset[LATENCY-1] |-> out_valid == $past(
      in_valid, LATENCY
  ) && (!out_valid || out_phase == $past(
      in_phase, LATENCY
  )));

  c_solve :
  cover property (@(posedge clk) disable iff (rst) solve_go);

endmodule

bind scw_enc scw_enc_sva u_enc_sva (
    .clk           (clk),
    .rst           (path_rst),
    .in_valid      (in.valid),
    .in_phase      (in.phase),
    .in_chain_start(in.chain_start),
    .in_pos        (in.pos),
    .in_term       (in.term),
    .in_data       (in.data),
    .out_valid     (out.valid),
    .out_phase     (out.phase),
    .solve_go      (solve_go),
    .solve_stage   (u_solve.stage)
);
