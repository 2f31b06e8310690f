// ============================================================================
// scw_cnp.sv : offset min-sum check update of one processor
// ============================================================================

module scw_cnp
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    input  logic                                  clk,
    input  logic                                  rst,
    // Stage 3
    input  post_t                                 lane_post [LANES][    Z],
    input  logic signed  [  MSG_W-1:0]            old_msg   [    Z][LANES],
    input  logic         [  LANES-1:0]            lane_valid,
    input  logic         [  LANES-1:0][ROW_W-1:0] lane_row,
    // Stage 5
    input  logic                                  acc_valid,
    input  logic         [PHASE_W-1:0]            acc_phase,
    // Stage 11
    input  logic                                  load_out,
    output phase_signs_t                          q_sign,
    output rb_rows_t                              acc,
    output logic                                  sat
);

  localparam int LANE_W = PLACE_W - PHASE_W;

  typedef logic [MAG_W-1:0] mag_t;

  // Minimum over lanes of one phase, idx is the lane
  typedef struct packed {
    mag_t              min1;
    mag_t              min2;
    logic [LANE_W-1:0] idx;
  } node_t;

  localparam node_t NODE_INIT = '{min1: mag_t'(MAG_MAX), min2: mag_t'(MAG_MAX), idx: '0};
  localparam row_state_t ROW_INIT = '{
      min1: mag_t'(MAG_MAX),
      min2: mag_t'(MAG_MAX),
      idx: PLACE_NONE
  };

  // Loops keep a simulator pragma that leaves them rolled. Unrolled, they make
  // the simulation model many times larger, and every processor has its own.

  // --------------------------------------------------------------------------
  // Merges
  // --------------------------------------------------------------------------
  // The first argument wins ties, which keeps the lowest place.
  function automatic node_t merge(input node_t first, input node_t second);
    node_t result;
    if (second.min1 < first.min1) begin
      result.min1 = second.min1;
      result.idx  = second.idx;
      result.min2 = (first.min1 < second.min2) ? first.min1 : second.min2;
    end else begin
      result.min1 = first.min1;
      result.idx  = first.idx;
      result.min2 = (second.min1 < first.min2) ? second.min1 : first.min2;
    end
    return result;
  endfunction

  function automatic row_state_t merge_row(input row_state_t first, input row_state_t second);
    row_state_t result;
    if (second.min1 < first.min1) begin
      result.min1 = second.min1;
      result.idx  = second.idx;
      result.min2 = (first.min1 < second.min2) ? first.min1 : second.min2;
    end else begin
      result.min1 = first.min1;
      result.idx  = first.idx;
      result.min2 = (second.min1 < first.min2) ? second.min1 : first.min2;
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Variable-to-check magnitude and sign
  // --------------------------------------------------------------------------
  // Processor 0 reads the zero state, whose messages are all zero.
  mag_t                                   mag          [Z] [LANES];
  logic         [   LANES-1:0]            post_sign    [Z];
  mag_t                                   mag_q4       [Z] [LANES];
  logic         [   LANES-1:0]            post_sign_q4 [Z];
  logic         [MAX_ROWS-1:0][LANES-1:0] row_lanes_q4;
  phase_signs_t                           sign_now;

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) begin
        logic signed [POST_W:0] q;
        logic        [POST_W:0] q_abs;
        if (PROC_INDEX == 0) begin
          q = (POST_W + 1)'($signed(lane_post[l][z]));
        end else begin
          q = (POST_W + 1)'($signed(lane_post[l][z])) - (POST_W + 1)'($signed(old_msg[z][l]));
        end
        q_abs = q[POST_W] ? -q : q;
        mag[z][l] = (q_abs > (POST_W + 1)'(MAG_MAX)) ? mag_t'(MAG_MAX) : q_abs[MAG_W-1:0];
        sign_now[z][l] = q[POST_W] && lane_valid[l];
        post_sign[z][l] = lane_post[l][z][POST_W-1];
      end
    end
  end

  if (PROC_INDEX == 0) begin : g_no_old
    // verilator lint_off UNUSEDSIGNAL
    logic signed [MSG_W-1:0] unused_old[Z][LANES];
    assign unused_old = old_msg;
    // verilator lint_on UNUSEDSIGNAL
  end

  always_ff @(posedge clk) begin
    mag_q4       <= mag;
    q_sign       <= sign_now;
    post_sign_q4 <= post_sign;
    for (int j = 0; j < MAX_ROWS; j++) begin
      for (int l = 0; l < LANES; l++) begin
        row_lanes_q4[j][l] <= lane_valid[l] && (lane_row[l] == ROW_W'(j));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Minimum tree, first three levels
  // --------------------------------------------------------------------------
  node_t                node          [Z] [MAX_ROWS][2];
  logic  [MAX_ROWS-1:0] q_parity      [Z];
  logic  [MAX_ROWS-1:0] post_parity   [Z];
  node_t                node_q5       [Z] [MAX_ROWS][2];
  logic  [MAX_ROWS-1:0] q_parity_q5   [Z];
  logic  [MAX_ROWS-1:0] post_parity_q5[Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int j = 0; j < MAX_ROWS; j++) begin
        node_t leaf  [  LANES];
        node_t level1[LANES/2];
        node_t level2[LANES/4];
        for (int l = 0; l < LANES; l++) begin
          leaf[l]     = NODE_INIT;
          leaf[l].idx = LANE_W'(l);
          if (row_lanes_q4[j][l]) leaf[l].min1 = mag_q4[z][l];
        end
        for (int n = 0; n < LANES / 2; n++) level1[n] = merge(leaf[2*n], leaf[2*n+1]);
        for (int n = 0; n < LANES / 4; n++) level2[n] = merge(level1[2*n], level1[2*n+1]);
        for (int n = 0; n < 2; n++) node[z][j][n] = merge(level2[2*n], level2[2*n+1]);
        q_parity[z][j]    = ^(q_sign[z] & row_lanes_q4[j]);
        post_parity[z][j] = ^(post_sign_q4[z] & row_lanes_q4[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    node_q5        <= node;
    q_parity_q5    <= q_parity;
    post_parity_q5 <= post_parity;
  end

  // --------------------------------------------------------------------------
  // Last level and accumulation
  // --------------------------------------------------------------------------
  // The phase joins the lane index here to make the place.
  logic                    acc_first;
  rb_rows_t                acc_next;
  logic     [MAX_ROWS-1:0] read_parity [Z];
  logic     [       Z-1:0] unsatisfied;

  assign acc_first = (acc_phase == '0);

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int j = 0; j < MAX_ROWS; j++) begin
        node_t      phase_min;
        row_state_t phase_row;
        phase_min = merge(node_q5[z][j][0], node_q5[z][j][1]);
        phase_row = '{
            min1: phase_min.min1,
            min2: phase_min.min2,
            idx: {acc_phase, phase_min.idx}
        };
        acc_next[z].rows[j] = merge_row(acc_first ? ROW_INIT : acc[z].rows[j], phase_row);
        acc_next[z].parity[j] = (acc_first ? 1'b0 : acc[z].parity[j]) ^ q_parity_q5[z][j];
      end
      unsatisfied[z] = |read_parity[z];
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      acc <= acc_next;
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        read_parity[z] <= (acc_first ? '0 : read_parity[z]) ^ post_parity_q5[z];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Satisfied flag
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      sat <= 1'b0;
    end else if (load_out) begin
      sat <= ~|unsatisfied;
    end
  end

endmodule
