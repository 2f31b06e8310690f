// ============================================================================
// scw_proc.sv : one check processor of the window decoder
// ============================================================================

module scw_proc
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    input logic            clk,
    input logic            rst,
          scw_cfg_if.unit  cfg,
          scw_proc_if.proc port,
          scw_link_if.dst  prev,
          scw_link_if.src  next
);

  // --------------------------------------------------------------------------
  // Pipeline stages, in cycles after the read
  // --------------------------------------------------------------------------
  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int LAST_PROC = N_PROC - 1;
  localparam int OLD_STAGE = 1;
  localparam int ACC_STAGE = 2;
  localparam int FORM_STAGE = ACC_STAGE;
  localparam int NEW_STAGE = ACC_STAGE + NUM_PHASES;
  localparam int HOLD_STAGE = NUM_PHASES;
  localparam int SAT_STAGE = 2 * NUM_PHASES - 1;
  localparam int MSG_STAGE = 2 * NUM_PHASES + 1;
  localparam int LOOKUP_STAGE = MSG_STAGE - 1;
  localparam int LINK_STAGE = 3 * NUM_PHASES;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;

  function automatic logic update(input logic valid, input logic skip,
                                  input logic [ITER_W-1:0] iters);
    return valid && !skip && (iters > ITER_W'(PROC_INDEX));
  endfunction

  // Edges of masked matrices leave the lane table, mask bit m for Bm
  function automatic proc_lanes_t active_lanes(input group_lanes_t lanes,
                                               input logic [NUM_MATS-1:0] mask);
    proc_lanes_t result;
    for (int l = 0; l < LANES; l++) begin
      result[l].valid = lanes[l].valid && !mask[lanes[l].mat];
      result[l].mat   = lanes[l].mat;
      result[l].row   = lanes[l].row;
      result[l].shift = lanes[l].shift[ROT_W-1:0];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Stage tags
  // --------------------------------------------------------------------------
  logic     [WB_STAGE:1]              tag_valid;
  logic     [WB_STAGE:1][PHASE_W-1:0] tag_phase;
  rb_desc_t [WB_STAGE:1]              tag_desc;

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[WB_STAGE-1:1], port.rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_phase <= {tag_phase[WB_STAGE-1:1], port.rd_phase};
    tag_desc  <= {tag_desc[WB_STAGE-1:1], port.rd_desc};
  end

  // Row-part copies load once per slot, each in its own stage of phase 0 or 5
  logic new_load;
  logic new_update;
  logic out_load;
  logic link_load;
  logic hold_load;
  logic old_load;
  logic sat_load;
  logic form_update;
  logic msg_enable;

  assign new_load = tag_valid[NEW_STAGE] && (tag_phase[NEW_STAGE] == '0);
  assign new_update = update(
      tag_desc[NEW_STAGE].valid, tag_desc[NEW_STAGE].skip, tag_desc[NEW_STAGE].iters
  );
  assign out_load = tag_valid[MSG_STAGE-1] && (tag_phase[MSG_STAGE-1] == '0);
  assign link_load = tag_valid[MSG_STAGE] && (tag_phase[MSG_STAGE] == PHASE_W'(LAST_PHASE));
  assign hold_load = tag_valid[HOLD_STAGE] && (tag_phase[HOLD_STAGE] == '0);
  assign old_load = tag_valid[2*NUM_PHASES] && (tag_phase[2*NUM_PHASES] == '0);
  assign sat_load = tag_valid[SAT_STAGE] && (tag_phase[SAT_STAGE] == '0);
  assign form_update = update(
      tag_desc[OLD_STAGE].valid, tag_desc[OLD_STAGE].skip, tag_desc[OLD_STAGE].iters
  );
  assign msg_enable = tag_valid[LOOKUP_STAGE] && update(
      tag_desc[LOOKUP_STAGE].valid, tag_desc[LOOKUP_STAGE].skip, tag_desc[LOOKUP_STAGE].iters
  );

  // --------------------------------------------------------------------------
  // Lane tables
  // --------------------------------------------------------------------------
  // Phases 6 and 7 never occur and read an empty table
  group_lanes_t [         1:0][(1 << PHASE_W)-1:0] padded;
  proc_lanes_t                                     rd_lanes;
  proc_lanes_t                                     look_lanes;
  proc_lanes_t                                     msg_lanes;
  proc_lanes_t                                     delta_lanes;
  logic         [NUM_MATS-1:0]                     rd_mask;
  logic         [NUM_MATS-1:0]                     look_mask;

  assign rd_mask = {port.rd_desc.mask_b3, port.rd_desc.mask_b2, port.rd_desc.mask_b1, 1'b0};
  assign look_mask = {
    tag_desc[LOOKUP_STAGE].mask_b3,
    tag_desc[LOOKUP_STAGE].mask_b2,
    tag_desc[LOOKUP_STAGE].mask_b1,
    1'b0
  };

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      padded[s] = '0;
      for (int k = 0; k < NUM_PHASES; k++) padded[s][k] = cfg.prof[s].lanes[k];
    end
    rd_lanes = active_lanes(padded[port.rd_desc.slot][port.rd_phase], rd_mask);
    look_lanes =
        active_lanes(padded[tag_desc[LOOKUP_STAGE].slot][tag_phase[LOOKUP_STAGE]], look_mask);
    for (int l = 0; l < LANES; l++) look_lanes[l].valid = look_lanes[l].valid && msg_enable;
  end

  always_ff @(posedge clk) begin
    msg_lanes   <= look_lanes;
    delta_lanes <= msg_lanes;
  end

  logic [LANES-1:0]            lane_valid_q;
  logic [LANES-1:0][ROW_W-1:0] lane_row_q;
  logic [LANES-1:0][MAT_W-1:0] rd_mat;
  logic [LANES-1:0][ROT_W-1:0] rd_shift;
  logic [LANES-1:0]            msg_valid;
  logic [LANES-1:0][ROW_W-1:0] msg_row;
  logic [LANES-1:0]            delta_valid;
  logic [LANES-1:0][MAT_W-1:0] delta_mat;
  logic [LANES-1:0][ROT_W-1:0] delta_shift;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      lane_valid_q[l] <= rd_lanes[l].valid;
      lane_row_q[l]   <= rd_lanes[l].row;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rd_mat[l]      = rd_lanes[l].mat;
      rd_shift[l]    = rd_lanes[l].shift;
      msg_valid[l]   = msg_lanes[l].valid;
      msg_row[l]     = msg_lanes[l].row;
      delta_valid[l] = delta_lanes[l].valid;
      delta_mat[l]   = delta_lanes[l].mat;
      delta_shift[l] = delta_lanes[l].shift;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_lanes;
  assign unused_lanes = ^{msg_lanes, delta_lanes, rd_lanes};
  // verilator lint_on UNUSEDSIGNAL

  // --------------------------------------------------------------------------
  // Permutation network
  // --------------------------------------------------------------------------
  lane_post_t           lane_post [LANES][Z];
  logic       [MSG_W:0] lane_delta[LANES][Z];

  scw_perm u_perm (
      .clk        (clk),
      .rd_post    (port.rd_post),
      .rd_mat     (rd_mat),
      .rd_shift   (rd_shift),
      .lane_post  (lane_post),
      .delta_valid(delta_valid),
      .delta_mat  (delta_mat),
      .delta_shift(delta_shift),
      .lane_delta (lane_delta),
      .wb_delta   (port.wb_delta)
  );

  // --------------------------------------------------------------------------
  // Received state
  // --------------------------------------------------------------------------
  phase_signs_t             old_neg;
  logic         [MAG_W-1:0] old_mag    [Z][LANES];
  phase_signs_t             wb_old_neg;
  logic         [MAG_W-1:0] wb_old_mag [Z][LANES];
  phase_signs_t             pass_signs;
  rb_rows_t                 pass_rows;

  if (PROC_INDEX == 0) begin : g_zero_state
    // Processor 0 starts from the zero state, whose messages are all zero.
    always_comb begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        pass_rows[z] = ZERO_CHECK_ROWS;
        for (int l = 0; l < LANES; l++) begin
          old_mag[z][l]    = '0;
          wb_old_mag[z][l] = '0;
        end
      end
    end
    assign old_neg    = '0;
    assign wb_old_neg = '0;
    assign pass_signs = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_prev;
    assign unused_prev = ^{prev.rows, prev.signs, hold_load, old_load};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_received
    phase_signs_t rx_signs;
    phase_signs_t wb_old_signs;
    rb_rows_t     held_rows;
    rb_rows_t     old_rows;

    // The link rows stand from the cycle after the read of phase 0 to the
    // cycle after the read of phase 5, and are held for the write-back.
    always_ff @(posedge clk) begin
      rx_signs <= prev.signs;
      if (hold_load) held_rows <= prev.rows;
      if (old_load) old_rows <= held_rows;
    end

    scw_delay #(
        .DELAY(MSG_STAGE - OLD_STAGE),
        .WIDTH($bits(phase_signs_t))
    ) u_old_signs (
        .clk(clk),
        .rst(rst),
        .in (rx_signs),
        .out(wb_old_signs)
    );

    scw_cnp_msg u_old_msg (
        .rows      (prev.rows),
        .signs     (rx_signs),
        .phase     (tag_phase[OLD_STAGE]),
        .offset    (tag_desc[OLD_STAGE].offset),
        .lane_valid(lane_valid_q),
        .lane_row  (lane_row_q),
        .neg       (old_neg),
        .mag       (old_mag)
    );

    scw_cnp_msg u_wb_old_msg (
        .rows      (old_rows),
        .signs     (wb_old_signs),
        .phase     (tag_phase[MSG_STAGE]),
        .offset    (tag_desc[MSG_STAGE].offset),
        .lane_valid(msg_valid),
        .lane_row  (msg_row),
        .neg       (wb_old_neg),
        .mag       (wb_old_mag)
    );

    assign pass_signs = rx_signs;
    assign pass_rows  = held_rows;
  end

  // --------------------------------------------------------------------------
  // Check-node update
  // --------------------------------------------------------------------------
  phase_signs_t form_signs;
  rb_rows_t     acc;

  scw_cnp #(
      .PROC_INDEX(PROC_INDEX)
  ) u_cnp (
      .clk        (clk),
      .rst        (rst),
      .lane_post  (lane_post),
      .old_neg    (old_neg),
      .old_mag    (old_mag),
      .lane_valid (lane_valid_q),
      .lane_row   (lane_row_q),
      .form_update(form_update),
      .pass_signs (pass_signs),
      .acc_phase  (tag_phase[ACC_STAGE]),
      .sat_take   (new_load),
      .sat_load   (sat_load),
      .form_signs (form_signs),
      .acc        (acc),
      .sat        (port.sat)
  );

  // --------------------------------------------------------------------------
  // Outgoing rows
  // --------------------------------------------------------------------------
  // The accumulator is final for one cycle only, so the new rows go through
  // one more copy before the write-back reads them.
  rb_rows_t new_rows;
  rb_rows_t out_rows;

  always_ff @(posedge clk) begin
    if (new_load) new_rows <= new_update ? acc : pass_rows;
    if (out_load) out_rows <= new_rows;
  end

  // --------------------------------------------------------------------------
  // Outgoing signs
  // --------------------------------------------------------------------------
  phase_signs_t new_signs;

  scw_delay #(
      .DELAY(MSG_STAGE - FORM_STAGE),
      .WIDTH($bits(phase_signs_t))
  ) u_new_signs (
      .clk(clk),
      .rst(rst),
      .in (form_signs),
      .out(new_signs)
  );

  // The last processor has no one to pass its state to.
  if (PROC_INDEX == LAST_PROC) begin : g_no_link
    assign next.signs = '0;

    always_comb begin
      for (int z = 0; z < Z; z++) next.rows[z] = '0;
    end

    // verilator lint_off UNUSEDSIGNAL
    logic unused_link;
    assign unused_link = link_load;
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_link
    rb_rows_t link_rows;

    always_ff @(posedge clk) begin
      if (link_load) link_rows <= out_rows;
    end

    scw_delay #(
        .DELAY(LINK_STAGE - FORM_STAGE),
        .WIDTH($bits(phase_signs_t))
    ) u_link_signs (
        .clk(clk),
        .rst(rst),
        .in (form_signs),
        .out(next.signs)
    );

    assign next.rows = link_rows;
  end

  // --------------------------------------------------------------------------
  // Write-back delta per lane
  // --------------------------------------------------------------------------
  typedef logic signed [MSG_W:0] lane_delta_t;

  function automatic lane_delta_t signed_msg(input logic neg, input logic [MAG_W-1:0] mag);
    return neg ? -lane_delta_t'({1'b0, mag}) : lane_delta_t'({1'b0, mag});
  endfunction

  phase_signs_t             wb_new_neg;
  logic         [MAG_W-1:0] wb_new_mag [Z][LANES];
  lane_delta_t              delta_q    [Z][LANES];

  scw_cnp_msg u_wb_new_msg (
      .rows      (out_rows),
      .signs     (new_signs),
      .phase     (tag_phase[MSG_STAGE]),
      .offset    (tag_desc[MSG_STAGE].offset),
      .lane_valid(msg_valid),
      .lane_row  (msg_row),
      .neg       (wb_new_neg),
      .mag       (wb_new_mag)
  );

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) begin
        delta_q[z][l] <= signed_msg(wb_new_neg[z][l], wb_new_mag[z][l]) -
            signed_msg(wb_old_neg[z][l], wb_old_mag[z][l]);
      end
    end
  end

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) lane_delta[l][z] = delta_q[z][l];
    end
  end

  // --------------------------------------------------------------------------
  // Write-back strobe
  // --------------------------------------------------------------------------
  assign port.wb_valid = tag_valid[WB_STAGE] && update(
      tag_desc[WB_STAGE].valid, tag_desc[WB_STAGE].skip, tag_desc[WB_STAGE].iters
  );
  assign port.wb_phase = tag_phase[WB_STAGE];

endmodule
