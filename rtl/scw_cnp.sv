// ============================================================================
// scw_cnp.sv : offset min-sum check-node processor
// ============================================================================

module scw_cnp
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    input  logic                        clk,
    input  logic                        rst,
    // Read side
    input  logic                        rd_valid,
    input  logic         [ PHASE_W-1:0] rd_phase,
    input  group_lanes_t                rd_lanes,
    input  rb_state_t                   st_in,
    input  logic         [OFFSET_W-1:0] fwd_offset,
    input  post_t                       lane_post  [LANES][Z],
    // Accumulation
    input  logic                        acc_valid,
    input  logic         [ PHASE_W-1:0] acc_phase,
    // Write-back
    input  logic                        wb_valid,
    input  logic         [ PHASE_W-1:0] wb_phase,
    input  logic                        wb_update,
    input  logic         [OFFSET_W-1:0] wb_offset,
    input  group_lanes_t                wb_lanes,
    output group_lanes_t                delta_lanes,
    output logic         [     MSG_W:0] lane_delta [LANES][Z],
    output rb_state_t                   st_out,
    output logic                        sat
);

  localparam int LAST_PHASE = NUM_PHASES - 1;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [MSG_W-1:0] msg_t;
  typedef logic [MSG_W:0] lane_delta_t;

  // Message of one edge before the offset
  typedef struct packed {
    logic neg;
    mag_t mag;
  } msg_fields_t;

  localparam row_state_t ROW_INIT = '{
      min1: mag_t'(MAG_MAX),
      min2: mag_t'(MAG_MAX),
      idx: EDGE_NONE
  };

  // Loops keep a simulator pragma that leaves them rolled. Unrolled, they make
  // the simulation model many times larger, and every processor has its own.

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic check_state_t zero_state();
    check_state_t state;
    state = '0;
    for (int j = 0; j < MAX_ROWS; j++) state.rows[j].idx = EDGE_NONE;
    return state;
  endfunction

  function automatic msg_fields_t edge_fields(
      input check_state_t state, input logic [ROW_W-1:0] row, input logic [EDGE_W-1:0] edge_idx);
    msg_fields_t                     fields;
    logic        [(1 << EDGE_W)-1:0] signs;
    signs      = (1 << EDGE_W)'(state.signs);
    fields.neg = state.parity[row] ^ signs[edge_idx];
    fields.mag = (state.rows[row].idx == edge_idx) ? state.rows[row].min2 : state.rows[row].min1;
    return fields;
  endfunction

  function automatic msg_fields_t less_offset(input msg_fields_t fields,
                                              input logic [OFFSET_W-1:0] offset);
    msg_fields_t result;
    result.neg = fields.neg;
    result.mag = (fields.mag > mag_t'(offset)) ? fields.mag - mag_t'(offset) : '0;
    return result;
  endfunction

  function automatic msg_t signed_msg(input msg_fields_t fields);
    return fields.neg ? -msg_t'(fields.mag) : msg_t'(fields.mag);
  endfunction

  // The first argument wins ties, which keeps the lowest edge index
  function automatic row_state_t merge(input row_state_t first, input row_state_t second);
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
  // Lane control per stage
  // --------------------------------------------------------------------------
  logic [    LANES-1:0][ ROW_W-1:0] lane_row_q1;
  logic [    LANES-1:0][ ROW_W-1:0] lane_row_q2;
  logic [    LANES-1:0]             lane_valid_q1;
  logic [    LANES-1:0]             lane_valid_q2;
  logic [    LANES-1:0][EDGE_W-1:0] lane_edge_q1;
  logic [    LANES-1:0][EDGE_W-1:0] lane_edge_q2;
  logic [    LANES-1:0][EDGE_W-1:0] lane_edge_q3;
  logic [    LANES-1:0][EDGE_W-1:0] lane_edge_q4;
  logic [ MAX_ROWS-1:0][ LANES-1:0] row_lanes_q3;
  logic [ MAX_ROWS-1:0][ LANES-1:0] row_lanes_q4;
  logic [MAX_EDGES-1:0][ LANES-1:0] edge_lanes_q5;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      lane_valid_q1[l] <= rd_lanes[l].valid;
      lane_valid_q2[l] <= lane_valid_q1[l];
      lane_row_q1[l]   <= rd_lanes[l].row;
      lane_row_q2[l]   <= lane_row_q1[l];
      lane_edge_q1[l]  <= rd_lanes[l].edge_idx;
      lane_edge_q2[l]  <= lane_edge_q1[l];
      lane_edge_q3[l]  <= lane_edge_q2[l];
      lane_edge_q4[l]  <= lane_edge_q3[l];
    end

    for (int j = 0; j < MAX_ROWS; j++) begin
      for (int l = 0; l < LANES; l++) begin
        row_lanes_q3[j][l] <= lane_valid_q2[l] && (lane_row_q2[l] == ROW_W'(j));
      end
    end
    row_lanes_q4 <= row_lanes_q3;

    /*verilator unroll_disable*/
    for (int e = 0; e < MAX_EDGES; e++) begin
      for (int l = 0; l < LANES; l++) begin
        edge_lanes_q5[e][l] <= (|{row_lanes_q4[0][l], row_lanes_q4[1][l], row_lanes_q4[2][l],
                                  row_lanes_q4[3][l]}) && (lane_edge_q4[l] == EDGE_W'(e));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage strobes
  // --------------------------------------------------------------------------
  logic rd_load;
  logic acc_first;
  logic acc_last;
  logic wb_first;
  logic load_out;

  assign rd_load   = rd_valid && (rd_phase == PHASE_W'(LAST_PHASE));
  assign acc_first = (acc_phase == '0);
  assign acc_last  = (acc_phase == PHASE_W'(LAST_PHASE));
  assign wb_first  = (wb_phase == '0);
  assign load_out  = wb_valid && wb_first;

  // --------------------------------------------------------------------------
  // Received state
  // --------------------------------------------------------------------------
  // Processor 0 starts from the zero state whatever its input carries.
  check_state_t st_read[Z];
  check_state_t st_old [Z];

  if (PROC_INDEX == 0) begin : g_first
    localparam check_state_t ZeroState = zero_state();

    always_comb begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        st_read[z] = ZeroState;
        st_old[z]  = ZeroState;
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    rb_state_t unused_st_in;
    logic      unused_load;
    assign unused_st_in = st_in;
    assign unused_load  = rd_load | acc_last;
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_chained
    check_state_t st_mid[Z];

    always_comb begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) st_read[z] = st_in[z];
    end

    // Keep the received state until its write-back two slots later
    always_ff @(posedge clk) begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        if (rd_load) st_mid[z] <= st_in[z];
        if (acc_valid && acc_last) st_old[z] <= st_mid[z];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Old message per lane
  // --------------------------------------------------------------------------
  msg_fields_t old_fields[Z][LANES];
  msg_fields_t old_q1    [Z][LANES];
  msg_t        old_msg   [Z][LANES];
  msg_t        old_msg_q2[Z][LANES];
  msg_t        old_msg_q3[Z][LANES];

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) begin
        old_fields[z][l] = edge_fields(st_read[z], rd_lanes[l].row, rd_lanes[l].edge_idx);
        old_msg[z][l]    = signed_msg(less_offset(old_q1[z][l], fwd_offset));
      end
    end
  end

  always_ff @(posedge clk) begin
    old_q1     <= old_fields;
    old_msg_q2 <= old_msg;
    old_msg_q3 <= old_msg_q2;
  end

  // --------------------------------------------------------------------------
  // Variable-to-check magnitude and sign
  // --------------------------------------------------------------------------
  mag_t             mag         [Z] [LANES];
  logic [LANES-1:0] q_sign      [Z];
  logic [LANES-1:0] post_sign   [Z];
  mag_t             mag_q4      [Z] [LANES];
  logic [LANES-1:0] q_sign_q4   [Z];
  logic [LANES-1:0] q_sign_q5   [Z];
  logic [LANES-1:0] post_sign_q4[Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) begin
        logic signed [POST_W:0] q;
        logic        [POST_W:0] q_abs;
        q = (POST_W + 1)'($signed(lane_post[l][z])) - (POST_W + 1)'($signed(old_msg_q3[z][l]));
        q_abs = q[POST_W] ? -q : q;
        mag[z][l] = (q_abs > (POST_W + 1)'(MAG_MAX)) ? mag_t'(MAG_MAX) : q_abs[MAG_W-1:0];
        q_sign[z][l] = q[POST_W];
        post_sign[z][l] = lane_post[l][z][POST_W-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    mag_q4       <= mag;
    q_sign_q4    <= q_sign;
    q_sign_q5    <= q_sign_q4;
    post_sign_q4 <= post_sign;
  end

  // --------------------------------------------------------------------------
  // Minimum tree, first two levels
  // --------------------------------------------------------------------------
  row_state_t                node          [Z] [MAX_ROWS][4];
  row_state_t                node_q5       [Z] [MAX_ROWS][4];
  logic       [MAX_ROWS-1:0] q_parity      [Z];
  logic       [MAX_ROWS-1:0] post_parity   [Z];
  logic       [MAX_ROWS-1:0] q_parity_q5   [Z];
  logic       [MAX_ROWS-1:0] post_parity_q5[Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int j = 0; j < MAX_ROWS; j++) begin
        row_state_t leaf  [  LANES];
        row_state_t level1[LANES/2];
        /*verilator unroll_disable*/
        for (int l = 0; l < LANES; l++) begin
          leaf[l] = ROW_INIT;
          if (row_lanes_q4[j][l]) begin
            leaf[l] = '{min1: mag_q4[z][l], min2: mag_t'(MAG_MAX), idx: lane_edge_q4[l]};
          end
        end
        for (int n = 0; n < LANES / 2; n++) level1[n] = merge(leaf[2*n], leaf[2*n+1]);
        for (int n = 0; n < 4; n++) node[z][j][n] = merge(level1[2*n], level1[2*n+1]);
        q_parity[z][j]    = ^(q_sign_q4[z] & row_lanes_q4[j]);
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
  // Last two levels and accumulation
  // --------------------------------------------------------------------------
  check_state_t                acc         [Z];
  check_state_t                acc_next    [Z];
  logic         [MAX_ROWS-1:0] read_parity [Z];
  logic         [       Z-1:0] unsatisfied;

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      acc_next[z] = acc[z];
      /*verilator unroll_disable*/
      for (int j = 0; j < MAX_ROWS; j++) begin
        row_state_t low;
        row_state_t high;
        low = merge(node_q5[z][j][0], node_q5[z][j][1]);
        high = merge(node_q5[z][j][2], node_q5[z][j][3]);
        acc_next[z].rows[j] = merge(acc_first ? ROW_INIT : acc[z].rows[j], merge(low, high));
        acc_next[z].parity[j] = (acc_first ? 1'b0 : acc[z].parity[j]) ^ q_parity_q5[z][j];
      end
      /*verilator unroll_disable*/
      for (int e = 0; e < MAX_EDGES; e++) begin
        acc_next[z].signs[e] = (acc_first ? 1'b0 : acc[z].signs[e]) |
                               (|(edge_lanes_q5[e] & q_sign_q5[z]));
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
  // Write-back delta per lane
  // --------------------------------------------------------------------------
  // In phase 0 the new state is still in the accumulator, one cycle before it
  // reaches the output register.
  group_lanes_t wb_lanes_q;
  check_state_t st_new     [Z];
  msg_fields_t  wb_new     [Z] [LANES];
  msg_fields_t  wb_old     [Z] [LANES];
  msg_fields_t  wb_new_q   [Z] [LANES];
  msg_fields_t  wb_old_q   [Z] [LANES];
  lane_delta_t  delta      [Z] [LANES];
  lane_delta_t  delta_q    [Z] [LANES];

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      st_new[z] = wb_first ? acc[z] : st_out[z];
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) begin
        msg_fields_t new_fields;
        msg_fields_t old_fields_wb;
        new_fields = edge_fields(st_new[z], wb_lanes[l].row, wb_lanes[l].edge_idx);
        old_fields_wb = edge_fields(st_old[z], wb_lanes[l].row, wb_lanes[l].edge_idx);
        wb_new[z][l] = less_offset(new_fields, wb_offset);
        wb_old[z][l] = less_offset(old_fields_wb, wb_offset);
        delta[z][l] = lane_delta_t'(signed_msg(wb_new_q[z][l])) -
            lane_delta_t'(signed_msg(wb_old_q[z][l]));
        if (!wb_lanes_q[l].valid) delta[z][l] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    wb_lanes_q  <= wb_lanes;
    delta_lanes <= wb_lanes_q;
    wb_new_q    <= wb_new;
    wb_old_q    <= wb_old;
    delta_q     <= delta;
  end

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) lane_delta[l][z] = delta_q[z][l];
    end
  end

  // --------------------------------------------------------------------------
  // Outgoing state and satisfied flag
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (load_out) begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) st_out[z] <= wb_update ? acc[z] : st_old[z];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sat <= 1'b0;
    end else if (load_out) begin
      sat <= ~|unsatisfied;
    end
  end

endmodule
