// ============================================================================
// scw_proc_sva.sv : processor schedule, write-back and link assertions
// ============================================================================

module scw_proc_sva
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        rd_valid,
    input logic         [ PHASE_W-1:0] rd_phase,
    input rb_desc_t                    rd_desc,
    input logic                        wb_valid,
    input logic         [ PHASE_W-1:0] wb_phase,
    input delta_word_t  [NUM_MATS-1:0] wb_delta,
    input logic                        sat,
    input rb_rows_t                    prev_rows,
    input phase_signs_t                prev_signs,
    input rb_rows_t                    next_rows,
    input phase_signs_t                next_signs
);

  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;
  localparam int OUT_STAGE = 2 * NUM_PHASES;
  localparam int LINK_STAGE = 3 * NUM_PHASES;
  localparam int LINK_LOAD_STAGE = 2 * NUM_PHASES + 1;
  localparam logic [NUM_MATS-1:0] MASK_B3_ALONE = 4'b1000;

  function automatic logic update(input logic valid, input logic skip,
                                  input logic [ITER_W-1:0] iters);
    return valid && !skip && (iters > ITER_W'(PROC_INDEX));
  endfunction

  function automatic rb_rows_t zero_rows();
    rb_rows_t rows;
    for (int z = 0; z < Z; z++) begin
      rows[z] = '0;
      for (int j = 0; j < MAX_ROWS; j++) rows[z].rows[j].idx = PLACE_NONE;
    end
    return rows;
  endfunction

  // --------------------------------------------------------------------------
  // Cycles since reset
  // --------------------------------------------------------------------------
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= 0;
    end else if (settled < LINK_STAGE) begin
      settled <= settled + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Read history
  // --------------------------------------------------------------------------
  logic [LINK_STAGE:1]               valid_line;
  logic [LINK_STAGE:1]               update_line;
  logic [LINK_STAGE:1][ PHASE_W-1:0] phase_line;
  logic [  WB_STAGE:1][NUM_MATS-1:0] mask_line;

  always_ff @(posedge clk) begin
    valid_line <= {valid_line[LINK_STAGE-1:1], rd_valid};
    mask_line <= {
      mask_line[WB_STAGE-1:1], {rd_desc.mask_b3, rd_desc.mask_b2, rd_desc.mask_b1, 1'b0}
    };
    update_line <= {
      update_line[LINK_STAGE-1:1], update(rd_desc.valid, rd_desc.skip, rd_desc.iters)
    };
    phase_line <= {phase_line[LINK_STAGE-1:1], rd_phase};
  end

  rb_rows_t     rows_line [LINK_STAGE];
  phase_signs_t signs_line[LINK_STAGE];

  always_ff @(posedge clk) begin
    rows_line[0]  <= prev_rows;
    signs_line[0] <= prev_signs;
    for (int s = 1; s < LINK_STAGE; s++) begin
      rows_line[s]  <= rows_line[s-1];
      signs_line[s] <= signs_line[s-1];
    end
  end

  logic wb_expected;
  logic out_load;
  logic link_load;
  logic passthrough;

  assign wb_expected = valid_line[WB_STAGE] && update_line[WB_STAGE];
  assign out_load = valid_line[OUT_STAGE] && (phase_line[OUT_STAGE] == '0);
  assign link_load   = valid_line[LINK_LOAD_STAGE] && (phase_line[LINK_LOAD_STAGE] == PHASE_W'(LAST_PHASE));
  assign passthrough = rd_valid && !update(rd_desc.valid, rd_desc.skip, rd_desc.iters);

  // --------------------------------------------------------------------------
  // Read schedule
  // --------------------------------------------------------------------------
  a_phase_range :
  assert property (@(posedge clk) disable iff (rst) rd_valid |-> rd_phase < PHASE_W'(NUM_PHASES));

  // A flush on loss of lock clears the record at once and may cut a slot
  // short, so the read may stop in any phase but never skips one.
  a_phase_step :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_phase != PHASE_W'(LAST_PHASE) |=> !rd_valid || rd_phase == $past(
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
  ));

  // The received rows stand from the cycle after the read of phase 0 to the
  // cycle after the read of phase 5.
  if (PROC_INDEX != 0) begin : g_received
    a_link_rows_held :
    assert property (@(posedge clk) disable iff (rst)
        valid_line[1] && phase_line[1] != '0 |-> $stable(
        prev_rows
    ));
  end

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

  // A masked matrix reaches no position, so its write-back word stays zero.
  for (genvar m = 1; m < NUM_MATS; m++) begin : g_masked
    a_masked_quiet :
    assert property (@(posedge clk) disable iff (rst)
        settled >= WB_STAGE && wb_valid && mask_line[WB_STAGE][m] |-> ~|wb_delta[m]);
  end

  // --------------------------------------------------------------------------
  // Outgoing state
  // --------------------------------------------------------------------------
  a_sat_held :
  assert property (@(posedge clk) disable iff (rst) settled >= OUT_STAGE && !out_load |-> $stable(
      sat
  ));

  // A processor that does not update passes on what it received, three
  // slots later. The last processor passes nothing on.
  if (PROC_INDEX != N_PROC - 1) begin : g_link
    // Expected link contents, held in signals because Verilator warns on a
    // function call inside a delayed property
    rb_rows_t     passed_rows;
    phase_signs_t passed_signs;

    assign passed_rows  = (PROC_INDEX == 0) ? zero_rows() : rows_line[LINK_STAGE-1];
    assign passed_signs = (PROC_INDEX == 0) ? '0 : signs_line[LINK_STAGE-1];

    a_link_rows_stable :
    assert property (@(posedge clk) disable iff (rst)
        settled >= LINK_STAGE && !link_load |=> $stable(
        next_rows
    ));

    // The rows are passed on at the end of a slot, so a slot that a flush
    // cuts short passes nothing and is left out.
    a_rows_passthrough :
    assert property (@(posedge clk) disable iff (rst)
        passthrough && rd_phase == '0 ##1 rd_valid [* NUM_PHASES - 1]
        |-> ##(LINK_STAGE + 2 - NUM_PHASES) next_rows == passed_rows);

    a_signs_passthrough :
    assert property (@(posedge clk) disable iff (rst)
        passthrough |-> ##LINK_STAGE
        next_signs == passed_signs);
  end

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_update :
  cover property (@(posedge clk) disable iff (rst) wb_valid && wb_phase == '0);
  c_passthrough :
  cover property (@(posedge clk) disable iff (rst) passthrough && rd_phase == '0);
  c_b3_write_back :
  cover property (@(posedge clk) disable iff (rst) wb_valid && |wb_delta[3]);
  c_b3_masked_alone :
  cover property (@(posedge clk) disable iff (rst)
      wb_valid && mask_line[WB_STAGE] == MASK_B3_ALONE);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) wb_valid && wb_phase == PHASE_W'(LAST_PHASE) ##1 wb_valid);

endmodule

bind scw_proc scw_proc_sva #(
    .PROC_INDEX(PROC_INDEX)
) u_proc_sva (
    .clk       (clk),
    .rst       (rst),
    .rd_valid  (port.rd_valid),
    .rd_phase  (port.rd_phase),
    .rd_desc   (port.rd_desc),
    .wb_valid  (port.wb_valid),
    .wb_phase  (port.wb_phase),
    .wb_delta  (port.wb_delta),
    .sat       (port.sat),
    .prev_rows (prev.rows),
    .prev_signs(prev.signs),
    .next_rows (next.rows),
    .next_signs(next.signs)
);
