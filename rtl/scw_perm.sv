// ============================================================================
// scw_perm.sv : circulant select and cyclic shifters of one processor
// ============================================================================

module scw_perm
  import scw_pkg::*;
(
    input  logic                                  clk,
    // Read side
    input  post_word_t  [NUM_MATS-1:0]            rd_post,
    input  logic        [   LANES-1:0][MAT_W-1:0] rd_mat,
    input  logic        [   LANES-1:0][ROT_W-1:0] rd_shift,
    output post_t                                 lane_post  [LANES][Z],
    // Write-back side
    input  logic        [   LANES-1:0]            delta_valid,
    input  logic        [   LANES-1:0][MAT_W-1:0] delta_mat,
    input  logic        [   LANES-1:0][ROT_W-1:0] delta_shift,
    input  logic        [     MSG_W:0]            lane_delta [LANES][Z],
    output delta_word_t [NUM_MATS-1:0]            wb_delta
);

  localparam int LOW_W = ROT_W / 2;
  localparam int HIGH_W = ROT_W - LOW_W;

  typedef logic [MSG_W:0] lane_delta_t;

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
  post_t                         post_q        [NUM_MATS][GROUP_COLS][Z];
  logic  [LANES-1:0][ MAT_W-1:0] mat_q;
  logic  [LANES-1:0][ LOW_W-1:0] shift_low_q;
  logic  [LANES-1:0][HIGH_W-1:0] shift_high_q;
  logic  [LANES-1:0][HIGH_W-1:0] shift_high_qq;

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
      mat_q[l]         <= rd_mat[l];
      shift_low_q[l]   <= rd_shift[l][LOW_W-1:0];
      shift_high_q[l]  <= rd_shift[l][ROT_W-1:LOW_W];
      shift_high_qq[l] <= shift_high_q[l];
    end
  end

  // --------------------------------------------------------------------------
  // Matrix select and forward shift
  // --------------------------------------------------------------------------
  post_t low_level [LANES][ LOW_W+1] [Z];
  post_t low_q     [LANES][       Z];
  post_t high_level[LANES][HIGH_W+1] [Z];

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
      for (int b = 0; b < LOW_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          low_level[l][b+1][z] = shift_low_q[l][b] ? low_level[l][b][wrap(z+forward_step(b))] :
              low_level[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) low_q[l] <= low_level[l][LOW_W];
  end

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      high_level[l][0] = low_q[l];
      for (int b = 0; b < HIGH_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          high_level[l][b+1][z] = shift_high_qq[l][b] ?
              high_level[l][b][wrap(z+forward_step(b+LOW_W))] : high_level[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) lane_post[l] <= high_level[l][HIGH_W];
  end

  // --------------------------------------------------------------------------
  // Inverse shift
  // --------------------------------------------------------------------------
  logic [LANES-1:0][HIGH_W-1:0] back_shift_high_q;
  logic [LANES-1:0]             back_valid_q;
  logic [LANES-1:0][ MAT_W-1:0] back_mat_q;

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      back_shift_high_q[l] <= delta_shift[l][ROT_W-1:LOW_W];
      back_valid_q[l]      <= delta_valid[l];
      back_mat_q[l]        <= delta_mat[l];
    end
  end

  lane_delta_t back_low  [LANES][ LOW_W+1] [Z];
  lane_delta_t back_low_q[LANES][       Z];
  lane_delta_t back_high [LANES][HIGH_W+1] [Z];
  lane_delta_t back_q    [LANES][       Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      back_low[l][0] = lane_delta[l];
      for (int b = 0; b < LOW_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          back_low[l][b+1][z] = delta_shift[l][b] ? back_low[l][b][wrap(z+backward_step(b))] :
              back_low[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) back_low_q[l] <= back_low[l][LOW_W];
  end

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      back_high[l][0] = back_low_q[l];
      for (int b = 0; b < HIGH_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          back_high[l][b+1][z] = back_shift_high_q[l][b] ?
              back_high[l][b][wrap(z+backward_step(b+LOW_W))] : back_high[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) back_q[l] <= back_high[l][HIGH_W];
  end

  // --------------------------------------------------------------------------
  // Column sums per matrix
  // --------------------------------------------------------------------------
  // The unmasked edges of one matrix in a column sit in adjacent lanes, so a
  // running sum that restarts at every change of matrix ends each run with
  // that matrix's sum.
  logic [   LANES-1:0]            joins;
  logic [   LANES-1:0]            join_q;
  logic [NUM_MATS-1:0][LANES-1:0] run_end_q;

  always_comb begin
    joins = '0;
    for (int a = 0; a < GROUP_COLS; a++) begin
      for (int e = 1; e < MAX_COL_EDGES; e++) begin
        joins[a*MAX_COL_EDGES+e] = back_valid_q[a*MAX_COL_EDGES+e]
            && back_valid_q[a*MAX_COL_EDGES+e-1]
            && (back_mat_q[a*MAX_COL_EDGES+e] == back_mat_q[a*MAX_COL_EDGES+e-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    join_q <= joins;
    for (int a = 0; a < GROUP_COLS; a++) begin
      for (int e = 0; e < MAX_COL_EDGES; e++) begin
        for (int m = 0; m < NUM_MATS; m++) begin
          run_end_q[m][a*MAX_COL_EDGES+e] <= back_valid_q[a*MAX_COL_EDGES+e]
              && (back_mat_q[a*MAX_COL_EDGES+e] == MAT_W'(m))
              && !((e < MAX_COL_EDGES - 1) && joins[(a*MAX_COL_EDGES+e+1)%LANES]);
        end
      end
    end
  end

  delta_t run[LANES][Z];
  delta_t sum[NUM_MATS][GROUP_COLS][Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int a = 0; a < GROUP_COLS; a++) begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        run[a*MAX_COL_EDGES][z] = DELTA_W'($signed(back_q[a*MAX_COL_EDGES][z]));
        for (int e = 1; e < MAX_COL_EDGES; e++) begin
          run[a*MAX_COL_EDGES+e][z] = DELTA_W'($signed(back_q[a*MAX_COL_EDGES+e][z]));
          if (join_q[a*MAX_COL_EDGES+e]) begin
            run[a*MAX_COL_EDGES+e][z] = run[a*MAX_COL_EDGES+e][z] + run[a*MAX_COL_EDGES+e-1][z];
          end
        end
        for (int m = 0; m < NUM_MATS; m++) begin
          sum[m][a][z] = '0;
          for (int e = 0; e < MAX_COL_EDGES; e++) begin
            if (run_end_q[m][a*MAX_COL_EDGES+e])
              sum[m][a][z] = sum[m][a][z] | run[a*MAX_COL_EDGES+e][z];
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
