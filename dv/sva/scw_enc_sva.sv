// ============================================================================
// scw_enc_sva.sv : encoder word order, memory, termination and latency checks
// ============================================================================

module scw_enc_sva
  import scw_pkg::*;
#(
    localparam int FB_LANES = GROUP_COLS * (MAX_COL_EDGES - 1)
) (
    input logic                                             clk,
    input logic                                             rst,
    input profile_t    [          1:0]                      prof,
    input logic                                             in_valid,
    input logic        [  PHASE_W-1:0]                      in_phase,
    input logic                                             in_chain_start,
    input logic        [    POS_W-1:0]                      in_pos,
    input logic                                             in_slot,
    input logic                                             in_term,
    input logic        [WORD_BITS-1:0]                      in_data,
    input logic                                             out_valid,
    input logic        [  PHASE_W-1:0]                      out_phase,
    input lane_table_t                                      chain_lanes,
    input logic                                             s2_valid,
    input logic        [  PHASE_W-1:0]                      s2_phase,
    input logic        [          1:0]                      s2_row_block,
    input logic        [    LANES-1:0]                      s2_en,
    input logic        [    LANES-1:0][         1:0]        s2_acc,
    input logic        [ MAX_MEMORY:0][MAX_ROWS-1:0][Z-1:0] acc,
    input logic                                             clear_all,
    input logic                                             solve_go,
    input logic        [          2:0]                      solve_stage,
    input logic        [          1:0]                      solve_row_block,
    input logic        [ FB_LANES-1:0]                      fb_en,
    input logic        [ FB_LANES-1:0][         1:0]        fb_acc
);

  localparam int LATENCY = 9;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(NUM_PHASES - 1);
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(POS_PER_FRAME - 1);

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
  // Chain memory
  // --------------------------------------------------------------------------
  // The memory is read from the slot only as the chain starts, as the tables
  // are. The framer bench rewrites a slot in the cycle after the commit that
  // releases it, while the last words of its chain are still in the encoder.
  function automatic bit has_b3(lane_table_t table_in);
    for (int k = 0; k < NUM_PHASES; k++) begin
      for (int l = 0; l < LANES; l++) begin
        if (table_in[k][l].valid && table_in[k][l].mat == MAT_W'(3)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic             in_start;
  logic [MEM_W-1:0] start_memory;
  logic [MEM_W-1:0] in_memory;
  logic             chain_open;
  logic [MEM_W-1:0] chain_memory;
  logic             chain_slot;
  logic [MEM_W-1:0] s1_memory;
  logic [MEM_W-1:0] s2_memory;
  logic [MEM_W-1:0] s3_memory;
  logic [MEM_W-1:0] solve_memory;

  assign in_start     = in_valid && in_chain_start && in_phase == '0;
  assign start_memory = prof[in_slot].memory;
  assign in_memory    = in_start ? start_memory : chain_memory;

  always_ff @(posedge clk) begin
    if (rst) begin
      chain_open <= 1'b0;
    end else if (in_start) begin
      chain_open <= 1'b1;
    end
    if (in_start) begin
      chain_memory <= start_memory;
      chain_slot   <= in_slot;
    end
    s1_memory <= in_memory;
    s2_memory <= s1_memory;
    s3_memory <= s2_memory;
    if (solve_go) solve_memory <= s3_memory;
  end

  a_slot_memory :
  assert property (@(posedge clk) disable iff (rst)
      in_start |-> start_memory inside {MEM_W'(MIN_MEMORY), MEM_W'(MAX_MEMORY)});

  a_slot_no_b3 :
  assert property (@(posedge clk) disable iff (rst)
      in_start && start_memory == MEM_W'(MIN_MEMORY) |-> !has_b3(
      prof[in_slot].lanes
  ));

  // The tables copied for the chain hold no B3 edge under memory 2.
  a_chain_no_b3 :
  assert property (@(posedge clk) disable iff (rst)
      chain_open && chain_memory == MEM_W'(MIN_MEMORY) |-> !has_b3(
      chain_lanes
  ));

  // A chain starts at the first position of a frame, and its slot, so its
  // memory, holds until the next chain starts.
  a_chain_frame :
  assert property (@(posedge clk) disable iff (rst) in_valid && in_chain_start |-> in_pos == '0);

  a_chain_slot :
  assert property (@(posedge clk) disable iff (rst)
      in_valid && chain_open && !in_start |-> in_slot == chain_slot);

  // --------------------------------------------------------------------------
  // Row blocks t+3
  // --------------------------------------------------------------------------
  // Under memory 2 neither an information edge nor a parity feedback reaches
  // row block t+3, so the set of row block t+3 stays clear while position t
  // is summed. In phase 0 that set is still being solved for position t-1.
  function automatic logic [LANES-1:0] info_b3(logic [LANES-1:0][1:0] target,
                                               logic [1:0] row_block);
    for (int l = 0; l < LANES; l++) info_b3[l] = target[l] == row_block + 2'd3;
  endfunction

  function automatic logic [FB_LANES-1:0] feedback_b3(logic [FB_LANES-1:0][1:0] target,
                                                      logic [1:0] row_block);
    for (int f = 0; f < FB_LANES; f++) feedback_b3[f] = target[f] == row_block + 2'd3;
  endfunction

  logic [1:0] t3_set;

  assign t3_set = s2_row_block + 2'd3;

  a_m2_info_no_b3 :
  assert property (@(posedge clk) disable iff (rst)
      s2_valid && s2_memory == MEM_W'(MIN_MEMORY) |-> (s2_en & info_b3(
      s2_acc, s2_row_block
  )) == '0);

  a_m2_feedback_no_b3 :
  assert property (@(posedge clk) disable iff (rst)
      solve_memory == MEM_W'(MIN_MEMORY) |-> (fb_en & feedback_b3(
      fb_acc, solve_row_block
  )) == '0);

  a_m2_t3_clear :
  assert property (@(posedge clk) disable iff (rst)
      s2_valid && s2_phase != '0 && s2_memory == MEM_W'(MIN_MEMORY) |-> acc[t3_set] == '0);

  // --------------------------------------------------------------------------
  // Termination positions
  // --------------------------------------------------------------------------
  // The M termination positions are 12-M to 11 of the last frame, so a run
  // of termination words starts at word 0 of position 12-M, lasts to the end
  // of the frame, and is followed by a chain start. Every chain but the first
  // after a reset follows such a run.
  logic             prev_valid;
  logic             prev_term;
  logic             prev_end;
  logic [POS_W-1:0] term_first;

  assign term_first = POS_W'(POS_PER_FRAME - int'(in_memory));

  always_ff @(posedge clk) begin
    if (rst) begin
      prev_valid <= 1'b0;
      prev_term  <= 1'b0;
      prev_end   <= 1'b0;
    end else begin
      prev_valid <= in_valid;
      prev_term  <= in_valid && in_term;
      prev_end   <= in_valid && in_term && in_pos == LAST_POS && in_phase == LAST_PHASE;
    end
  end

  a_term_first :
  assert property (@(posedge clk) disable iff (rst)
      in_valid && in_term && !prev_term |-> in_pos == term_first && in_phase == '0);

  a_term_held :
  assert property (@(posedge clk) disable iff (rst) in_valid && prev_term && !prev_end |-> in_term);

  a_term_chain_end :
  assert property (@(posedge clk) disable iff (rst) in_valid && prev_end |-> in_start);

  a_chain_after_term :
  assert property (@(posedge clk) disable iff (rst) in_start && prev_valid |-> prev_end);

  a_term_zero :
  assert property (@(posedge clk) disable iff (rst) in_valid && in_term |-> in_data == '0);

  // The last termination position feeds no row block, because its feedback
  // would land after the next chain has cleared the sets.
  a_term_no_feedback :
  assert property (@(posedge clk) disable iff (rst) clear_all |-> ##5 fb_en == '0);

  c_term_memory_2 :
  cover property (@(posedge clk) disable iff (rst)
      in_valid && in_term && in_phase == '0 && in_pos == POS_W'(POS_PER_FRAME - MIN_MEMORY) &&
      !prev_term);

  c_term_memory_3 :
  cover property (@(posedge clk) disable iff (rst)
      in_valid && in_term && in_phase == '0 && in_pos == POS_W'(POS_PER_FRAME - MAX_MEMORY));

  c_chain_m2_m3 :
  cover property (@(posedge clk) disable iff (rst)
      in_start && prev_end && chain_memory == MEM_W'(MIN_MEMORY) &&
      start_memory == MEM_W'(MAX_MEMORY));

  c_chain_m3_m2 :
  cover property (@(posedge clk) disable iff (rst)
      in_start && prev_end && chain_memory == MEM_W'(MAX_MEMORY) &&
      start_memory == MEM_W'(MIN_MEMORY));

  // --------------------------------------------------------------------------
  // One solve per slot
  // --------------------------------------------------------------------------
  a_solve_free :
  assert property (@(posedge clk) disable iff (rst) solve_go |-> solve_stage == '0);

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
    .clk            (clk),
    .rst            (path_rst),
    .prof           (cfg.prof),
    .in_valid       (in.valid),
    .in_phase       (in.phase),
    .in_chain_start (in.chain_start),
    .in_pos         (in.pos),
    .in_slot        (in.slot),
    .in_term        (in.term),
    .in_data        (in.data),
    .out_valid      (out.valid),
    .out_phase      (out.phase),
    .chain_lanes    (chain_lanes),
    .s2_valid       (s2_tag.valid),
    .s2_phase       (s2_tag.phase),
    .s2_row_block   (s2_row_block),
    .s2_en          (s2_en),
    .s2_acc         (s2_acc),
    .acc            (acc),
    .clear_all      (clear_all),
    .solve_go       (solve_go),
    .solve_stage    (u_solve.stage[2:0]),
    .solve_row_block(u_solve.row_block_q),
    .fb_en          (fb_en),
    .fb_acc         (fb_acc)
);
