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
    input logic            scan_en,
          scw_cfg_if.unit  cfg,
          scw_proc_if.proc port,
          scw_link_if.dst  prev,
          scw_link_if.src  next
);

  // --------------------------------------------------------------------------
  // Pipeline stages, in cycles after the read
  // --------------------------------------------------------------------------
  localparam int LAST_PROC = N_PROC - 1;
  localparam int OLD_STAGE = 1;
  localparam int ACC_STAGE = 2;
  localparam int FORM_STAGE = ACC_STAGE;
  localparam int LOOKUP_STAGE = 2 * NUM_PHASES;
  localparam int MSG_STAGE = LOOKUP_STAGE + 1;
  localparam int LINK_STAGE = 3 * NUM_PHASES;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;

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
  // Stage tags and enables
  // --------------------------------------------------------------------------
  logic     [ WB_STAGE:1][PHASE_W-1:0] tag_phase;
  rb_desc_t [MSG_STAGE:1]              tag_desc;
  logic                                satisfied;
  logic                                hold_load;
  logic                                new_load;
  logic                                out_load;
  logic                                link_load;
  logic                                old_write;
  logic                                new_write;
  logic                                line_read;
  logic                                link_write;
  logic                                link_read;
  logic                                gate_read;
  logic                                gate_check;
  logic                                gate_acc;
  logic                                gate_hold;
  logic                                gate_new;
  logic                                gate_out;
  logic                                gate_link;
  logic                                gate_msg;
  logic                                gate_delta;
  logic                                gate_back;
  logic                                gate_sum;

  scw_proc_ctl #(
      .PROC_INDEX(PROC_INDEX)
  ) u_ctl (
      .clk       (clk),
      .rst       (rst),
      .rd_valid  (port.rd_valid),
      .rd_phase  (port.rd_phase),
      .rd_desc   (port.rd_desc),
      .satisfied (satisfied),
      .tag_phase (tag_phase),
      .tag_desc  (tag_desc),
      .hold_load (hold_load),
      .new_load  (new_load),
      .out_load  (out_load),
      .link_load (link_load),
      .old_write (old_write),
      .new_write (new_write),
      .line_read (line_read),
      .link_write(link_write),
      .link_read (link_read),
      .gate_read (gate_read),
      .gate_check(gate_check),
      .gate_acc  (gate_acc),
      .gate_hold (gate_hold),
      .gate_new  (gate_new),
      .gate_out  (gate_out),
      .gate_link (gate_link),
      .gate_msg  (gate_msg),
      .gate_delta(gate_delta),
      .gate_back (gate_back),
      .gate_sum  (gate_sum),
      .sat       (port.sat),
      .wb_valid  (port.wb_valid),
      .wb_phase  (port.wb_phase)
  );

  // --------------------------------------------------------------------------
  // Clock gates
  // --------------------------------------------------------------------------
  // Each stage group has its own gate. Every register behind a gate keeps
  // its load enable, so a gate held open for scan or debug changes no value.
  logic gate_open_q;
  logic test_enable;

  always_ff @(posedge clk) begin
    if (rst) begin
      gate_open_q <= 1'b0;
    end else begin
      gate_open_q <= cfg.gate_open;
    end
  end

  assign test_enable = scan_en | gate_open_q;

  logic gclk_read;
  logic gclk_check;
  logic gclk_acc;
  logic gclk_new;
  logic gclk_out;
  logic gclk_msg;
  logic gclk_delta;
  logic gclk_back;
  logic gclk_sum;

  scw_clkgate u_gate_read (
      .clk        (clk),
      .enable     (gate_read),
      .test_enable(test_enable),
      .gated_clk  (gclk_read)
  );

  scw_clkgate u_gate_check (
      .clk        (clk),
      .enable     (gate_check),
      .test_enable(test_enable),
      .gated_clk  (gclk_check)
  );

  scw_clkgate u_gate_acc (
      .clk        (clk),
      .enable     (gate_acc),
      .test_enable(test_enable),
      .gated_clk  (gclk_acc)
  );

  scw_clkgate u_gate_new (
      .clk        (clk),
      .enable     (gate_new),
      .test_enable(test_enable),
      .gated_clk  (gclk_new)
  );

  scw_clkgate u_gate_out (
      .clk        (clk),
      .enable     (gate_out),
      .test_enable(test_enable),
      .gated_clk  (gclk_out)
  );

  scw_clkgate u_gate_msg (
      .clk        (clk),
      .enable     (gate_msg),
      .test_enable(test_enable),
      .gated_clk  (gclk_msg)
  );

  scw_clkgate u_gate_delta (
      .clk        (clk),
      .enable     (gate_delta),
      .test_enable(test_enable),
      .gated_clk  (gclk_delta)
  );

  scw_clkgate u_gate_back (
      .clk        (clk),
      .enable     (gate_back),
      .test_enable(test_enable),
      .gated_clk  (gclk_back)
  );

  scw_clkgate u_gate_sum (
      .clk        (clk),
      .enable     (gate_sum),
      .test_enable(test_enable),
      .gated_clk  (gclk_sum)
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
  end

  always_ff @(posedge gclk_msg) begin
    msg_lanes <= look_lanes;
  end

  always_ff @(posedge gclk_delta) begin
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

  always_ff @(posedge gclk_read) begin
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
      .clk_read   (gclk_read),
      .clk_back   (gclk_back),
      .clk_sum    (gclk_sum),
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

  if (PROC_INDEX == 0) begin : g_zero_state
    // Processor 0 starts from the zero state, whose messages are all zero.
    always_comb begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        for (int l = 0; l < LANES; l++) begin
          old_mag[z][l]    = '0;
          wb_old_mag[z][l] = '0;
        end
      end
    end
    assign old_neg    = '0;
    assign wb_old_neg = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_prev;
    assign unused_prev = ^{prev.rows, prev.signs, hold_load, old_write, gate_hold};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_received
    phase_signs_t rx_signs;
    phase_signs_t wb_old_signs;
    rb_rows_t     held_rows;
    rb_rows_t     old_rows;
    logic         gclk_hold;

    scw_clkgate u_gate_hold (
        .clk        (clk),
        .enable     (gate_hold),
        .test_enable(test_enable),
        .gated_clk  (gclk_hold)
    );

    // The link rows stand from the cycle after the read of phase 0 to the
    // cycle after the read of phase 5, and are held for the write-back.
    always_ff @(posedge gclk_read) begin
      rx_signs <= prev.signs;
    end

    always_ff @(posedge gclk_hold) begin
      if (hold_load) held_rows <= prev.rows;
    end

    always_ff @(posedge gclk_out) begin
      if (out_load) old_rows <= held_rows;
    end

    scw_delay #(
        .DELAY(MSG_STAGE - OLD_STAGE),
        .WIDTH($bits(phase_signs_t))
    ) u_old_signs (
        .clk     (clk),
        .rst     (rst),
        .write_en(old_write),
        .read_en (line_read),
        .in      (rx_signs),
        .out     (wb_old_signs)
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
  end

  // --------------------------------------------------------------------------
  // Check-node update
  // --------------------------------------------------------------------------
  phase_signs_t form_signs;
  rb_rows_t     acc;

  scw_cnp #(
      .PROC_INDEX(PROC_INDEX)
  ) u_cnp (
      .clk_check (gclk_check),
      .clk_acc   (gclk_acc),
      .lane_post (lane_post),
      .old_neg   (old_neg),
      .old_mag   (old_mag),
      .lane_valid(lane_valid_q),
      .lane_row  (lane_row_q),
      .acc_phase (tag_phase[ACC_STAGE]),
      .form_signs(form_signs),
      .acc       (acc),
      .satisfied (satisfied)
  );

  // --------------------------------------------------------------------------
  // Outgoing rows
  // --------------------------------------------------------------------------
  // The accumulator is final for one cycle only, so the new rows go through
  // one more copy before the write-back reads them.
  rb_rows_t new_rows;
  rb_rows_t out_rows;

  always_ff @(posedge gclk_new) begin
    if (new_load) new_rows <= acc;
  end

  always_ff @(posedge gclk_out) begin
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
      .clk     (clk),
      .rst     (rst),
      .write_en(new_write),
      .read_en (line_read),
      .in      (form_signs),
      .out     (new_signs)
  );

  // The last processor has no one to pass its state to.
  if (PROC_INDEX == LAST_PROC) begin : g_no_link
    assign next.signs = '0;

    always_comb begin
      for (int z = 0; z < Z; z++) next.rows[z] = '0;
    end

    // verilator lint_off UNUSEDSIGNAL
    logic unused_link;
    assign unused_link = ^{link_load, link_write, link_read, gate_link};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_link
    rb_rows_t link_rows;
    logic     gclk_link;

    scw_clkgate u_gate_link (
        .clk        (clk),
        .enable     (gate_link),
        .test_enable(test_enable),
        .gated_clk  (gclk_link)
    );

    always_ff @(posedge gclk_link) begin
      if (link_load) link_rows <= out_rows;
    end

    // The link line takes the new line's output, which is only read once the
    // stop is known, so a stopped row block writes nothing into it.
    scw_delay #(
        .DELAY(LINK_STAGE - MSG_STAGE),
        .WIDTH($bits(phase_signs_t))
    ) u_link_signs (
        .clk     (clk),
        .rst     (rst),
        .write_en(link_write),
        .read_en (link_read),
        .in      (new_signs),
        .out     (next.signs)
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

  always_ff @(posedge gclk_delta) begin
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

endmodule
