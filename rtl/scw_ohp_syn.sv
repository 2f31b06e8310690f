// ============================================================================
// scw_ohp_syn.sv : row-block syndromes on exit hard decisions
// ============================================================================

module scw_ohp_syn
  import scw_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst,
    // Exit word, one per cycle
    input  logic                         word_valid,
    input  logic                         word_first,
    input  logic                         word_last,
    // Last cycle of every exit slot, valid or not
    input  logic                         slot_end,
    input  group_lanes_t                 lanes,
    input  logic         [WORD_BITS-1:0] hard,
    input  logic                         mask_b1,
    input  logic                         mask_b2,
    input  logic                         mask_b3,
    // Row block of the slot, four cycles after its last cycle
    output logic                         done,
    output logic                         nonzero
);

  localparam int COARSE = 16;
  localparam int COARSE_W = $clog2(COARSE);
  localparam int COARSE_BITS = Z + COARSE - 1;

  typedef logic [Z-1:0] circ_t;
  typedef circ_t [MAX_ROWS-1:0] rows_t;

  // --------------------------------------------------------------------------
  // Lane shifters, two stages
  // --------------------------------------------------------------------------
  // Lane l carries bit (z + shift) mod Z of its column into check z.
  logic  [COARSE_BITS-1:0] coarse       [LANES];
  circ_t                   rotated      [LANES];
  lane_t                   coarse_lane  [LANES];
  lane_t                   rotated_lane [LANES];
  logic  [            3:0] coarse_ctl;
  logic  [            3:0] rotated_ctl;
  logic  [            2:0] coarse_mask;
  logic  [            2:0] rotated_mask;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      circ_t column;
      column = hard[(l/MAX_COL_EDGES)*Z+:Z];
      coarse[l] <= COARSE_BITS'({column, column} >> {lanes[l].shift[SHIFT_W-1:COARSE_W], COARSE_W'(0)});
      coarse_lane[l] <= lanes[l];
      rotated[l] <= Z'(coarse[l] >> coarse_lane[l].shift[COARSE_W-1:0]);
      rotated_lane[l] <= coarse_lane[l];
    end
    coarse_mask  <= {mask_b3, mask_b2, mask_b1};
    rotated_mask <= coarse_mask;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      coarse_ctl  <= '0;
      rotated_ctl <= '0;
    end else begin
      coarse_ctl  <= {slot_end, word_last, word_first, word_valid};
      rotated_ctl <= coarse_ctl;
    end
  end

  // --------------------------------------------------------------------------
  // Contributions per matrix and row
  // --------------------------------------------------------------------------
  rows_t contribution[NUM_MATS];

  always_comb begin
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        contribution[m][j] = '0;
        for (int l = 0; l < LANES; l++) begin
          if (rotated_lane[l].valid && rotated_lane[l].mat == MAT_W'(unsigned'(m)) &&
              rotated_lane[l].row == ROW_W'(unsigned'(j))) begin
            contribution[m][j] ^= rotated[l];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Accumulators
  // --------------------------------------------------------------------------
  // Position t adds to row block t through B0 and to row block t+m through
  // Bm. The B1 to B3 parts wait here until their row block closes.
  localparam int HOLD_B3 = 3;

  rows_t acc_b0;
  rows_t acc_b1;
  rows_t acc_b2;
  rows_t acc_b3;
  rows_t next_b1;
  rows_t next_b2;
  rows_t later_b2;
  rows_t held_b3[HOLD_B3];
  rows_t syndrome;
  logic syndrome_done;

  always_ff @(posedge clk) begin
    if (rotated_ctl[0]) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        circ_t sum_b0;
        circ_t sum_b1;
        circ_t sum_b2;
        circ_t sum_b3;
        sum_b0 = (rotated_ctl[1] ? '0 : acc_b0[j]) ^ contribution[0][j];
        sum_b1 = (rotated_ctl[1] ? '0 : acc_b1[j]) ^ contribution[1][j];
        sum_b2 = (rotated_ctl[1] ? '0 : acc_b2[j]) ^ contribution[2][j];
        sum_b3 = (rotated_ctl[1] ? '0 : acc_b3[j]) ^ contribution[3][j];
        acc_b0[j] <= sum_b0;
        acc_b1[j] <= sum_b1;
        acc_b2[j] <= sum_b2;
        acc_b3[j] <= sum_b3;
        if (rotated_ctl[2]) begin
          syndrome[j] <= sum_b0 ^ (rotated_mask[0] ? '0 : next_b1[j]) ^
                         (rotated_mask[1] ? '0 : later_b2[j]) ^
                         (rotated_mask[2] ? '0 : held_b3[HOLD_B3-1][j]);
          next_b1[j] <= sum_b1;
          next_b2[j] <= sum_b2;
          later_b2[j] <= next_b2[j];
          held_b3[0][j] <= sum_b3;
          for (int d = 1; d < HOLD_B3; d++) held_b3[d][j] <= held_b3[d-1][j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      syndrome_done <= 1'b0;
      done          <= 1'b0;
    end else begin
      syndrome_done <= rotated_ctl[3];
      done          <= syndrome_done;
    end
  end

  always_ff @(posedge clk) begin
    nonzero <= |syndrome;
  end

endmodule
