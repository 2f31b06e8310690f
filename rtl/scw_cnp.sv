// ============================================================================
// scw_cnp.sv : offset min-sum check update of one processor
// ============================================================================

module scw_cnp
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    // Stage 2 and accumulator clocks
    input  logic                                  clk_check,
    input  logic                                  clk_acc,
    // Stage 1
    input  lane_post_t                            lane_post [LANES][    Z],
    input  phase_signs_t                          old_neg,
    input  logic         [  MAG_W-1:0]            old_mag   [    Z][LANES],
    input  logic         [  LANES-1:0]            lane_valid,
    input  logic         [  LANES-1:0][ROW_W-1:0] lane_row,
    // Stage 2
    input  logic         [PHASE_W-1:0]            acc_phase,
    output phase_signs_t                          form_signs,
    output rb_rows_t                              acc,
    // Every check read with even parity, valid once the accumulator is final
    output logic                                  satisfied
);

  localparam int LANE_W = PLACE_W - PHASE_W;
  localparam int Q_W = LANE_POST_W + 1;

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
  mag_t                     mag         [Z] [LANES];
  logic         [LANES-1:0] post_sign   [Z];
  mag_t                     mag_q2      [Z] [LANES];
  logic         [LANES-1:0] post_sign_q2[Z];
  phase_signs_t             sign_now;

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) begin
        logic signed [Q_W-1:0] q;
        logic        [Q_W-1:0] q_abs;
        logic        [Q_W-1:0] old_term;
        q = Q_W'($signed(lane_post[l][z]));
        if (PROC_INDEX != 0) begin
          // L - R_old, with R_old negative when old_neg is set
          old_term = {{(Q_W - MAG_W) {1'b0}}, old_mag[z][l]} ^ {Q_W{!old_neg[z][l]}};
          q = q + $signed(old_term) + Q_W'(!old_neg[z][l]);
        end
        q_abs = q[Q_W-1] ? -q : q;
        mag[z][l] = (q_abs > Q_W'(MAG_MAX)) ? mag_t'(MAG_MAX) : q_abs[MAG_W-1:0];
        sign_now[z][l] = q[Q_W-1] && lane_valid[l];
        post_sign[z][l] = lane_post[l][z][LANE_POST_W-1];
      end
    end
  end

  if (PROC_INDEX == 0) begin : g_no_old
    // verilator lint_off UNUSEDSIGNAL
    logic unused_old;
    always_comb begin
      unused_old = ^old_neg;
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        for (int l = 0; l < LANES; l++) unused_old = unused_old ^ (^old_mag[z][l]);
      end
    end
    // verilator lint_on UNUSEDSIGNAL
  end

  always_ff @(posedge clk_check) begin
    mag_q2       <= mag;
    form_signs   <= sign_now;
    post_sign_q2 <= post_sign;
  end

  // The lane-row flags are registered once for every ROW_GROUP checks. A
  // single copy would drive the leaves of all Z minimum trees and start the
  // worst path of the processor with a deep buffer tree. The copies are
  // equal, so they carry keep to stop synthesis from joining them again.
  localparam int ROW_GROUP = 8;
  localparam int ROW_COPIES = (Z + ROW_GROUP - 1) / ROW_GROUP;

  (* keep *) logic [MAX_ROWS-1:0][LANES-1:0] row_lanes_q2[ROW_COPIES];

  always_ff @(posedge clk_check) begin
    for (int c = 0; c < ROW_COPIES; c++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        for (int l = 0; l < LANES; l++) begin
          row_lanes_q2[c][j][l] <= lane_valid[l] && (lane_row[l] == ROW_W'(j));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Minimum tree and accumulation
  // --------------------------------------------------------------------------
  // Leaves carry the lane and the phase joins it here to make the place.
  logic                    acc_first;
  rb_rows_t                acc_next;
  logic     [MAX_ROWS-1:0] post_parity [Z];
  logic     [MAX_ROWS-1:0] read_parity [Z];
  logic     [       Z-1:0] unsatisfied;

  assign acc_first = (acc_phase == '0);

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int j = 0; j < MAX_ROWS; j++) begin
        node_t      level     [LANES*2-1];
        row_state_t phase_row;
        for (int l = 0; l < LANES; l++) begin
          level[l]     = NODE_INIT;
          level[l].idx = LANE_W'(l);
          if (row_lanes_q2[z/ROW_GROUP][j][l]) level[l].min1 = mag_q2[z][l];
        end
        for (int n = 0; n < LANES - 1; n++) level[LANES+n] = merge(level[2*n], level[2*n+1]);
        phase_row = '{
            min1: level[2*LANES-2].min1,
            min2: level[2*LANES-2].min2,
            idx: {acc_phase, level[2*LANES-2].idx}
        };
        acc_next[z].rows[j] = merge_row(acc_first ? ROW_INIT : acc[z].rows[j], phase_row);
        acc_next[z].parity[j] = (acc_first ? 1'b0 : acc[z].parity[j])
                                ^ (^(form_signs[z] & row_lanes_q2[z/ROW_GROUP][j]));
        post_parity[z][j] = ^(post_sign_q2[z] & row_lanes_q2[z/ROW_GROUP][j]);
      end
      unsatisfied[z] = |read_parity[z];
    end
  end

  // The accumulator restarts at phase 0, so a row block that was not read
  // leaves nothing behind that a later one takes.
  always_ff @(posedge clk_acc) begin
    acc <= acc_next;
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      read_parity[z] <= (acc_first ? '0 : read_parity[z]) ^ post_parity[z];
    end
  end

  assign satisfied = ~|unsatisfied;

endmodule
