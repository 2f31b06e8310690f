// ============================================================================
// scw_cnp_msg.sv : lane messages of one phase from a check state
// ============================================================================

module scw_cnp_msg
  import scw_pkg::*;
(
    input  rb_rows_t                               rows,
    input  phase_signs_t                           signs,
    input  logic         [ PHASE_W-1:0]            phase,
    input  logic         [OFFSET_W-1:0]            offset,
    input  logic         [   LANES-1:0]            lane_valid,
    input  logic         [   LANES-1:0][ROW_W-1:0] lane_row,
    output logic signed  [   MSG_W-1:0]            msg       [Z][LANES]
);

  localparam int LANE_W = PLACE_W - PHASE_W;

  typedef logic [MAG_W-1:0] mag_t;

  // Loops keep a simulator pragma that leaves them rolled. Unrolled, they make
  // the simulation model many times larger, and every processor has its own.

  // --------------------------------------------------------------------------
  // Offset and minimum place per row
  // --------------------------------------------------------------------------
  function automatic mag_t less_offset(input mag_t mag, input logic [OFFSET_W-1:0] amount);
    return (mag > mag_t'(amount)) ? mag - mag_t'(amount) : '0;
  endfunction

  mag_t                min1_less[Z] [MAX_ROWS];
  mag_t                min2_less[Z] [MAX_ROWS];
  logic [MAX_ROWS-1:0] at_phase [Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        min1_less[z][j] = less_offset(rows[z].rows[j].min1, offset);
        min2_less[z][j] = less_offset(rows[z].rows[j].min2, offset);
        at_phase[z][j]  = rows[z].rows[j].idx[PLACE_W-1:LANE_W] == phase;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane select
  // --------------------------------------------------------------------------
  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < LANES; l++) begin
        logic [LANE_W-1:0] min_lane;
        logic              is_min;
        logic              neg;
        mag_t              mag;
        min_lane = rows[z].rows[lane_row[l]].idx[LANE_W-1:0];
        is_min   = at_phase[z][lane_row[l]] && (min_lane == LANE_W'(l));
        mag    = is_min ? min2_less[z][lane_row[l]] : min1_less[z][lane_row[l]];
        neg    = rows[z].parity[lane_row[l]] ^ signs[z][l];
        if (!lane_valid[l]) msg[z][l] = '0;
        else if (neg) msg[z][l] = -MSG_W'(mag);
        else msg[z][l] = MSG_W'(mag);
      end
    end
  end

endmodule
