// ============================================================================
// scw_proc_sva.sv : processor schedule and write-back assertions
// ============================================================================

module scw_proc_sva
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       rd_valid,
    input logic        [ PHASE_W-1:0] rd_phase,
    input rb_desc_t                   rd_desc,
    input rb_state_t                  st_in,
    input logic                       wb_valid,
    input logic        [ PHASE_W-1:0] wb_phase,
    input delta_word_t [NUM_MATS-1:0] wb_delta,
    input rb_state_t                  st_out,
    input logic                       sat
);

  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;
  localparam int OUT_STAGE = 2 * NUM_PHASES;

  function automatic logic update(input logic valid, input logic skip,
                                  input logic [ITER_W-1:0] iters);
    return valid && !skip && (iters > ITER_W'(PROC_INDEX));
  endfunction

  function automatic rb_state_t zero_state();
    rb_state_t state;
    for (int z = 0; z < Z; z++) begin
      state[z] = '0;
      for (int j = 0; j < MAX_ROWS; j++) state[z].rows[j].idx = EDGE_NONE;
    end
    return state;
  endfunction

  // --------------------------------------------------------------------------
  // Cycles since reset
  // --------------------------------------------------------------------------
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= 0;
    end else if (settled < WB_STAGE) begin
      settled <= settled + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Read history
  // --------------------------------------------------------------------------
  logic      [WB_STAGE:1]              valid_line;
  logic      [WB_STAGE:1]              update_line;
  logic      [WB_STAGE:1][PHASE_W-1:0] phase_line;
  rb_state_t                           state_line  [OUT_STAGE];

  always_ff @(posedge clk) begin
    valid_line <= {valid_line[WB_STAGE-1:1], rd_valid};
    update_line <= {update_line[WB_STAGE-1:1], update(rd_desc.valid, rd_desc.skip, rd_desc.iters)};
    phase_line <= {phase_line[WB_STAGE-1:1], rd_phase};
    state_line[0] <= st_in;
    for (int s = 1; s < OUT_STAGE; s++) state_line[s] <= state_line[s-1];
  end

  logic wb_expected;
  logic out_load;
  logic passthrough;

  assign wb_expected = valid_line[WB_STAGE] && update_line[WB_STAGE];
  assign out_load    = valid_line[OUT_STAGE] && (phase_line[OUT_STAGE] == '0);
  assign passthrough = out_load && !update_line[OUT_STAGE];

  // --------------------------------------------------------------------------
  // Read schedule
  // --------------------------------------------------------------------------
  a_phase_range :
  assert property (@(posedge clk) disable iff (rst) rd_valid |-> rd_phase < PHASE_W'(NUM_PHASES));

  a_phase_step :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_phase != PHASE_W'(LAST_PHASE) |=> rd_valid && rd_phase == $past(
      rd_phase
  ) + 1'b1);

  a_slot_wrap :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_phase == PHASE_W'(LAST_PHASE) |=> !rd_valid || rd_phase == '0);

  a_slot_start :
  assert property (@(posedge clk) disable iff (rst) !rd_valid ##1 rd_valid |-> rd_phase == '0);

  a_slot_inputs_held :
  assert property (@(posedge clk) disable iff (rst) rd_valid && rd_phase != '0 |-> $stable(
      rd_desc
  ) && $stable(
      st_in
  ));

  // --------------------------------------------------------------------------
  // Write-back timing
  // --------------------------------------------------------------------------
  a_wb_schedule :
  assert property (@(posedge clk) disable iff (rst) settled >= WB_STAGE |-> wb_valid == wb_expected);

  a_wb_phase :
  assert property (@(posedge clk) disable iff (rst)
      settled >= WB_STAGE && wb_valid |-> wb_phase == phase_line[WB_STAGE]);

  // Deltas are also zero when the strobe is low, so a missed strobe cannot hide a write.
  a_wb_quiet :
  assert property (@(posedge clk) disable iff (rst)
      settled >= WB_STAGE && !wb_valid |-> ~|wb_delta);

  // --------------------------------------------------------------------------
  // Outgoing state
  // --------------------------------------------------------------------------
  a_state_held :
  assert property (@(posedge clk) disable iff (rst) settled >= OUT_STAGE && !out_load |-> $stable(
      st_out
  ) && $stable(
      sat
  ));

  a_state_passthrough :
  assert property (@(posedge clk) disable iff (rst)
      settled >= OUT_STAGE && passthrough |->
      st_out == ((PROC_INDEX == 0) ? zero_state() : state_line[OUT_STAGE-1]));

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_update :
  cover property (@(posedge clk) disable iff (rst) wb_valid && wb_phase == '0);
  c_passthrough :
  cover property (@(posedge clk) disable iff (rst) settled >= OUT_STAGE && passthrough);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) wb_valid && wb_phase == PHASE_W'(LAST_PHASE) ##1 wb_valid);

endmodule

bind scw_proc scw_proc_sva #(
    .PROC_INDEX(PROC_INDEX)
) u_proc_sva (
    .clk     (clk),
    .rst     (rst),
    .rd_valid(port.rd_valid),
    .rd_phase(port.rd_phase),
    .rd_desc (port.rd_desc),
    .st_in   (port.st_in),
    .wb_valid(port.wb_valid),
    .wb_phase(port.wb_phase),
    .wb_delta(port.wb_delta),
    .st_out  (port.st_out),
    .sat     (port.sat)
);
