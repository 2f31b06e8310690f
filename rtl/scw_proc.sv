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
  localparam int OLD_STAGE = 3;
  localparam int FORM_STAGE = 4;
  localparam int ACC_STAGE = 5;
  localparam int HOLD_STAGE = ACC_STAGE + 1;
  localparam int OUT_STAGE = 2 * NUM_PHASES - 1;
  localparam int MSG_STAGE = OUT_STAGE + 1;
  localparam int LINK_STAGE = 3 * NUM_PHASES;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;

  localparam row_state_t ZERO_ROW = '{min1: '0, min2: '0, idx: PLACE_NONE};
  localparam check_rows_t ZERO_ROWS = '{rows: '{default: ZERO_ROW}, parity: '0};

  function automatic logic update(input logic valid, input logic skip,
                                  input logic [ITER_W-1:0] iters);
    return valid && !skip && (iters > ITER_W'(PROC_INDEX));
  endfunction

  // Edges of masked matrices leave the lane table
  function automatic proc_lanes_t active_lanes(input group_lanes_t lanes, input logic mask_b1,
                                               input logic mask_b2);
    proc_lanes_t result;
    for (int l = 0; l < LANES; l++) begin
      result[l].valid = lanes[l].valid && !(mask_b1 && lanes[l].mat == MAT_W'(1))
                        && !(mask_b2 && lanes[l].mat == MAT_W'(2));
      result[l].mat = lanes[l].mat;
      result[l].row = lanes[l].row;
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

  logic rd_load;
  logic hold_load;
  logic out_load;
  logic out_update;
  logic link_load;
  logic form_update;
  logic msg_enable;

  assign rd_load = port.rd_valid && (port.rd_phase == PHASE_W'(LAST_PHASE));
  assign hold_load = tag_valid[HOLD_STAGE] && (tag_phase[HOLD_STAGE] == PHASE_W'(LAST_PHASE));
  assign out_load = tag_valid[OUT_STAGE] && (tag_phase[OUT_STAGE] == '0);
  assign out_update = update(
      tag_desc[OUT_STAGE].valid, tag_desc[OUT_STAGE].skip, tag_desc[OUT_STAGE].iters
  );
  assign link_load = tag_valid[MSG_STAGE] && (tag_phase[MSG_STAGE] == PHASE_W'(LAST_PHASE));
  assign form_update = update(
      tag_desc[FORM_STAGE].valid, tag_desc[FORM_STAGE].skip, tag_desc[FORM_STAGE].iters
  );
  assign msg_enable = tag_valid[MSG_STAGE-1] && update(
      tag_desc[MSG_STAGE-1].valid, tag_desc[MSG_STAGE-1].skip, tag_desc[MSG_STAGE-1].iters
  );

  // --------------------------------------------------------------------------
  // Lane tables
  // --------------------------------------------------------------------------
  // Phases 6 and 7 never occur and read an empty table
  group_lanes_t [1:0][(1 << PHASE_W)-1:0] padded;
  proc_lanes_t                            rd_lanes;
  proc_lanes_t                            look_lanes;
  proc_lanes_t                            msg_lanes;
  proc_lanes_t                            delta_lanes;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      padded[s] = '0;
      for (int k = 0; k < NUM_PHASES; k++) padded[s][k] = cfg.prof[s].lanes[k];
    end
    rd_lanes = active_lanes(padded[port.rd_desc.slot][port.rd_phase], port.rd_desc.mask_b1,
                            port.rd_desc.mask_b2);
    look_lanes = active_lanes(
      padded[tag_desc[MSG_STAGE-1].slot][tag_phase[MSG_STAGE-1]],
      tag_desc[MSG_STAGE-1].mask_b1,
      tag_desc[MSG_STAGE-1].mask_b2
    );
    for (int l = 0; l < LANES; l++) look_lanes[l].valid = look_lanes[l].valid && msg_enable;
  end

  always_ff @(posedge clk) begin
    msg_lanes   <= look_lanes;
    delta_lanes <= msg_lanes;
  end

  // Read lanes per stage
  logic [OLD_STAGE:1][LANES-1:0]            lane_valid_q;
  logic [OLD_STAGE:1][LANES-1:0][ROW_W-1:0] lane_row_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      lane_valid_q[1][l] <= rd_lanes[l].valid;
      lane_row_q[1][l]   <= rd_lanes[l].row;
    end
    for (int s = 2; s <= OLD_STAGE; s++) begin
      lane_valid_q[s] <= lane_valid_q[s-1];
      lane_row_q[s]   <= lane_row_q[s-1];
    end
  end

  logic [LANES-1:0]            msg_valid;
  logic [LANES-1:0][ROW_W-1:0] msg_row;
  logic [LANES-1:0][MAT_W-1:0] rd_mat;
  logic [LANES-1:0][ROT_W-1:0] rd_shift;
  logic [LANES-1:0]            delta_valid;
  logic [LANES-1:0][MAT_W-1:0] delta_mat;
  logic [LANES-1:0][ROT_W-1:0] delta_shift;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      msg_valid[l]   = msg_lanes[l].valid;
      msg_row[l]     = msg_lanes[l].row;
      rd_mat[l]      = rd_lanes[l].mat;
      rd_shift[l]    = rd_lanes[l].shift;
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
  post_t           lane_post [LANES][Z];
  logic  [MSG_W:0] lane_delta[LANES][Z];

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
  logic signed  [MSG_W-1:0] old_msg    [Z] [LANES];
  logic signed  [MSG_W-1:0] wb_old_msg [Z] [LANES];
  phase_signs_t             pass_signs;
  check_rows_t              pass_rows  [Z];

  if (PROC_INDEX == 0) begin : g_zero_state
    // Processor 0 starts from the zero state, whose messages are all zero.
    always_comb begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        pass_rows[z] = ZERO_ROWS;
        for (int l = 0; l < LANES; l++) begin
          old_msg[z][l]    = '0;
          wb_old_msg[z][l] = '0;
        end
      end
    end
    assign pass_signs = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_prev;
    assign unused_prev = ^{prev.rows, prev.signs, rd_load, hold_load};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_received
    phase_signs_t [MSG_STAGE:0] rx_signs;
    rb_rows_t                   held_rows;
    rb_rows_t                   old_rows;
    rb_rows_t                   read_rows;

    // Received signs, one stage per cycle
    assign rx_signs[0] = prev.signs;

    always_ff @(posedge clk) begin
      for (int s = 1; s <= MSG_STAGE; s++) rx_signs[s] <= rx_signs[s-1];
    end

    // The link changes after the read of phase 5, so later phases take the
    // held copy.
    always_ff @(posedge clk) begin
      if (rd_load) held_rows <= prev.rows;
      if (hold_load) old_rows <= held_rows;
    end

    assign read_rows = (tag_phase[OLD_STAGE] < PHASE_W'(NUM_PHASES - OLD_STAGE)) ?
        prev.rows : held_rows;

    scw_cnp_msg u_old_msg (
        .rows      (read_rows),
        .signs     (rx_signs[OLD_STAGE]),
        .phase     (tag_phase[OLD_STAGE]),
        .offset    (tag_desc[OLD_STAGE].offset),
        .lane_valid(lane_valid_q[OLD_STAGE]),
        .lane_row  (lane_row_q[OLD_STAGE]),
        .msg       (old_msg)
    );

    scw_cnp_msg u_wb_old_msg (
        .rows      (old_rows),
        .signs     (rx_signs[MSG_STAGE]),
        .phase     (tag_phase[MSG_STAGE]),
        .offset    (tag_desc[MSG_STAGE].offset),
        .lane_valid(msg_valid),
        .lane_row  (msg_row),
        .msg       (wb_old_msg)
    );

    assign pass_signs = rx_signs[FORM_STAGE];

    always_comb begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) pass_rows[z] = held_rows[z];
    end
  end

  // --------------------------------------------------------------------------
  // Check-node update
  // --------------------------------------------------------------------------
  phase_signs_t q_sign;
  rb_rows_t     acc;

  scw_cnp #(
      .PROC_INDEX(PROC_INDEX)
  ) u_cnp (
      .clk       (clk),
      .rst       (rst),
      .lane_post (lane_post),
      .old_msg   (old_msg),
      .lane_valid(lane_valid_q[OLD_STAGE]),
      .lane_row  (lane_row_q[OLD_STAGE]),
      .acc_valid (tag_valid[ACC_STAGE]),
      .acc_phase (tag_phase[ACC_STAGE]),
      .load_out  (out_load),
      .q_sign    (q_sign),
      .acc       (acc),
      .sat       (port.sat)
  );

  // --------------------------------------------------------------------------
  // Outgoing signs
  // --------------------------------------------------------------------------
  // A delay line that shifts every cycle keeps lane l of phase k at one bit.
  phase_signs_t [LINK_STAGE:FORM_STAGE+1] tx_signs;

  always_ff @(posedge clk) begin
    tx_signs[FORM_STAGE+1] <= form_update ? q_sign : pass_signs;
    for (int s = FORM_STAGE + 2; s <= LINK_STAGE; s++) tx_signs[s] <= tx_signs[s-1];
  end

  assign next.signs = tx_signs[LINK_STAGE];

  // --------------------------------------------------------------------------
  // Outgoing rows
  // --------------------------------------------------------------------------
  rb_rows_t out_rows;
  rb_rows_t link_rows;

  always_ff @(posedge clk) begin
    if (out_load) begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) out_rows[z] <= out_update ? acc[z] : pass_rows[z];
    end
    if (link_load) link_rows <= out_rows;
  end

  assign next.rows = link_rows;

  // --------------------------------------------------------------------------
  // Write-back delta per lane
  // --------------------------------------------------------------------------
  typedef logic [MSG_W:0] lane_delta_t;

  logic signed [MSG_W-1:0] wb_new_msg[Z][LANES];
  lane_delta_t             delta_q   [Z][LANES];

  scw_cnp_msg u_wb_new_msg (
      .rows      (out_rows),
      .signs     (tx_signs[MSG_STAGE]),
      .phase     (tag_phase[MSG_STAGE]),
      .offset    (tag_desc[MSG_STAGE].offset),
      .lane_valid(msg_valid),
      .lane_row  (msg_row),
      .msg       (wb_new_msg)
  );

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) begin
        delta_q[z][l] <= lane_delta_t'(wb_new_msg[z][l]) - lane_delta_t'(wb_old_msg[z][l]);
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
