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
    output phase_signs_t                           neg,
    output logic         [   MAG_W-1:0]            mag       [Z][LANES]
);

  localparam int LANE_W = PLACE_W - PHASE_W;

  typedef logic [MAG_W-1:0] mag_t;

  // Loops keep a simulator pragma that leaves them rolled. Unrolled, they make
  // the simulation model many times larger, and every processor has its own.

  // --------------------------------------------------------------------------
  // Row of each lane
  // --------------------------------------------------------------------------
  // An empty or masked lane has no row, so its magnitude is zero.
  logic [LANES-1:0][MAX_ROWS-1:0] row_hot;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        row_hot[l][j] = lane_valid[l] && (lane_row[l] == ROW_W'(j));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Offset and minimum lane per row
  // --------------------------------------------------------------------------
  function automatic mag_t less_offset(input mag_t value, input logic [OFFSET_W-1:0] amount);
    return (value > mag_t'(amount)) ? value - mag_t'(amount) : '0;
  endfunction

  mag_t                           min1_less[Z] [MAX_ROWS];
  mag_t                           min2_less[Z] [MAX_ROWS];
  logic [MAX_ROWS-1:0][LANES-1:0] min_lane [Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int z = 0; z < Z; z++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        row_state_t row;
        row = rows[z].rows[j];
        min1_less[z][j] = less_offset(row.min1, offset);
        min2_less[z][j] = less_offset(row.min2, offset);
        for (int l = 0; l < LANES; l++) begin
          min_lane[z][j][l] = (row.idx[PLACE_W-1:LANE_W] == phase)
                              && (row.idx[LANE_W-1:0] == LANE_W'(l));
        end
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
        mag_t value;
        logic parity;
        value  = '0;
        parity = 1'b0;
        for (int j = 0; j < MAX_ROWS; j++) begin
          if (row_hot[l][j]) begin
            value  = value | (min_lane[z][j][l] ? min2_less[z][j] : min1_less[z][j]);
            parity = parity | rows[z].parity[j];
          end
        end
        mag[z][l] = value;
        neg[z][l] = parity ^ signs[z][l];
      end
    end
  end

endmodule
