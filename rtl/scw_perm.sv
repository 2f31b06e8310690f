// ============================================================================
// scw_perm.sv : circulant select and cyclic shifters of one processor
// ============================================================================

module scw_perm
  import scw_pkg::*;
(
    input  logic                        clk,
    // Read side
    input  post_word_t   [NUM_MATS-1:0] rd_post,
    input  group_lanes_t                rd_lanes,
    output post_t                       lane_post  [LANES][Z],
    // Write-back side
    input  group_lanes_t                delta_lanes,
    input  logic         [     MSG_W:0] lane_delta [LANES][Z],
    output delta_word_t  [NUM_MATS-1:0] wb_delta
);

  localparam int HALF_SHIFT_W = SHIFT_W / 2;

  // Loops keep a simulator pragma that leaves them rolled. Unrolled, they make
  // the simulation model many times larger, and every processor has its own.

  // --------------------------------------------------------------------------
  // Rotation steps
  // --------------------------------------------------------------------------
  // Shift bit b rotates by 2^b mod Z, so each bit is one fixed wiring step.
  function automatic int forward_step(input int bit_index);
    int step;
    step = 1;
    for (int b = 0; b < bit_index; b++) begin
      step = 2 * step;
      if (step >= Z) step = step - Z;
    end
    return step;
  endfunction

  function automatic int backward_step(input int bit_index);
    return (forward_step(bit_index) == 0) ? 0 : Z - forward_step(bit_index);
  endfunction

  function automatic int wrap(input int index);
    return (index >= Z) ? index - Z : index;
  endfunction

  // --------------------------------------------------------------------------
  // Read registers
  // --------------------------------------------------------------------------
  post_t                               post_q       [NUM_MATS][GROUP_COLS][Z];
  logic  [LANES-1:0][       MAT_W-1:0] mat_q;
  logic  [LANES-1:0][     SHIFT_W-1:0] shift_q;
  logic  [LANES-1:0][HALF_SHIFT_W-1:0] shift_high_q;

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int a = 0; a < GROUP_COLS; a++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) post_q[m][a][z] <= rd_post[m][a*Z+z];
      end
    end
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      mat_q[l]        <= rd_lanes[l].mat;
      shift_q[l]      <= rd_lanes[l].shift;
      shift_high_q[l] <= shift_q[l][SHIFT_W-1:HALF_SHIFT_W];
    end
  end

  // --------------------------------------------------------------------------
  // Matrix select and forward shift
  // --------------------------------------------------------------------------
  post_t low_level [LANES][HALF_SHIFT_W+1] [Z];
  post_t low_q     [LANES][             Z];
  post_t high_level[LANES][HALF_SHIFT_W+1] [Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        case (mat_q[l])
          MAT_W'(0): low_level[l][0][z] = post_q[0][l/MAX_COL_EDGES][z];
          MAT_W'(1): low_level[l][0][z] = post_q[1][l/MAX_COL_EDGES][z];
          MAT_W'(2): low_level[l][0][z] = post_q[2][l/MAX_COL_EDGES][z];
          default:   low_level[l][0][z] = '0;
        endcase
      end
      for (int b = 0; b < HALF_SHIFT_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          low_level[l][b+1][z] = shift_q[l][b] ? low_level[l][b][wrap(z+forward_step(b))] :
              low_level[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) low_q[l] <= low_level[l][HALF_SHIFT_W];
  end

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      high_level[l][0] = low_q[l];
      for (int b = 0; b < HALF_SHIFT_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          high_level[l][b+1][z] = shift_high_q[l][b] ?
              high_level[l][b][wrap(z+forward_step(b+HALF_SHIFT_W))] : high_level[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) lane_post[l] <= high_level[l][HALF_SHIFT_W];
  end

  // --------------------------------------------------------------------------
  // Inverse shift
  // --------------------------------------------------------------------------
  logic [LANES-1:0][HALF_SHIFT_W-1:0] back_shift_high_q;
  logic [LANES-1:0]                   back_valid_q;
  logic [LANES-1:0]                   sum_valid_q;
  logic [LANES-1:0][       MAT_W-1:0] back_mat_q;
  logic [LANES-1:0][       MAT_W-1:0] sum_mat_q;

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      back_shift_high_q[l] <= delta_lanes[l].shift[SHIFT_W-1:HALF_SHIFT_W];
      back_valid_q[l]      <= delta_lanes[l].valid;
      sum_valid_q[l]       <= back_valid_q[l];
      back_mat_q[l]        <= delta_lanes[l].mat;
      sum_mat_q[l]         <= back_mat_q[l];
    end
  end

  logic [MSG_W:0] back_low  [LANES][HALF_SHIFT_W+1] [Z];
  logic [MSG_W:0] back_low_q[LANES][             Z];
  logic [MSG_W:0] back_high [LANES][HALF_SHIFT_W+1] [Z];
  logic [MSG_W:0] back_q    [LANES][             Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      back_low[l][0] = lane_delta[l];
      for (int b = 0; b < HALF_SHIFT_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          back_low[l][b+1][z] = delta_lanes[l].shift[b] ? back_low[l][b][wrap(z+backward_step(b))] :
              back_low[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) back_low_q[l] <= back_low[l][HALF_SHIFT_W];
  end

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      back_high[l][0] = back_low_q[l];
      for (int b = 0; b < HALF_SHIFT_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          back_high[l][b+1][z] = back_shift_high_q[l][b] ?
              back_high[l][b][wrap(z+backward_step(b+HALF_SHIFT_W))] : back_high[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) back_q[l] <= back_high[l][HALF_SHIFT_W];
  end

  // --------------------------------------------------------------------------
  // Column sums per matrix
  // --------------------------------------------------------------------------
  delta_t sum[NUM_MATS][GROUP_COLS][Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int a = 0; a < GROUP_COLS; a++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          sum[m][a][z] = '0;
          for (int e = 0; e < MAX_COL_EDGES; e++) begin
            if (sum_valid_q[a*MAX_COL_EDGES+e] && sum_mat_q[a*MAX_COL_EDGES+e] == MAT_W'(m)) begin
              sum[m][a][z] = sum[m][a][z] + DELTA_W'($signed(back_q[a*MAX_COL_EDGES+e][z]));
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int a = 0; a < GROUP_COLS; a++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) wb_delta[m][a*Z+z] <= sum[m][a][z];
      end
    end
  end

endmodule
