// ============================================================================
// scw_perm.sv : circulant select and cyclic shifters of one processor
// ============================================================================

module scw_perm
  import scw_pkg::*;
(
    // Read, inverse-shift and sum stage clocks
    input  logic                                  clk_read,
    input  logic                                  clk_back,
    input  logic                                  clk_sum,
    // Read side
    input  post_word_t  [NUM_MATS-1:0]            rd_post,
    input  logic        [   LANES-1:0][MAT_W-1:0] rd_mat,
    input  logic        [   LANES-1:0][ROT_W-1:0] rd_shift,
    output lane_post_t                            lane_post  [LANES][Z],
    // Write-back side
    input  logic        [   LANES-1:0]            delta_valid,
    input  logic        [   LANES-1:0][MAT_W-1:0] delta_mat,
    input  logic        [   LANES-1:0][ROT_W-1:0] delta_shift,
    input  logic        [     MSG_W:0]            lane_delta [LANES][Z],
    output delta_word_t [NUM_MATS-1:0]            wb_delta
);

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
  // Clamp, matrix select and forward shift
  // --------------------------------------------------------------------------
  function automatic lane_post_t clamp(input post_t value);
    if (value > post_t'(LANE_POST_MAX)) return lane_post_t'(LANE_POST_MAX);
    if (value < -post_t'(LANE_POST_MAX)) return -lane_post_t'(LANE_POST_MAX);
    return lane_post_t'(value);
  endfunction

  // Each lane selects its matrix ahead of the read register, where the words
  // arrive straight from conveyor registers, so that no four-to-one select
  // sits in front of the shifters and the Q stage. The lane register holds as
  // many bits as four clamped words.
  lane_post_t                        clamped [NUM_MATS][GROUP_COLS] [Z];
  lane_post_t                        picked  [   LANES][         Z];
  lane_post_t                        picked_q[   LANES][         Z];
  logic       [LANES-1:0][ROT_W-1:0] shift_q;
  lane_post_t                        level   [   LANES][   ROT_W+1] [Z];

  always_comb begin
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int a = 0; a < GROUP_COLS; a++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) clamped[m][a][z] = clamp(rd_post[m][a*Z+z]);
      end
    end
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      /*verilator unroll_disable*/
      for (int z = 0; z < Z; z++) begin
        case (rd_mat[l])
          MAT_W'(0): picked[l][z] = clamped[0][l/MAX_COL_EDGES][z];
          MAT_W'(1): picked[l][z] = clamped[1][l/MAX_COL_EDGES][z];
          MAT_W'(2): picked[l][z] = clamped[2][l/MAX_COL_EDGES][z];
          default:   picked[l][z] = clamped[3][l/MAX_COL_EDGES][z];
        endcase
      end
    end
  end

  always_ff @(posedge clk_read) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) picked_q[l] <= picked[l];
    shift_q <= rd_shift;
  end

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      level[l][0] = picked_q[l];
      for (int b = 0; b < ROT_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          level[l][b+1][z] = shift_q[l][b] ? level[l][b][wrap(z+forward_step(b))] : level[l][b][z];
        end
      end
    end
  end

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) lane_post[l] = level[l][ROT_W];
  end

  // --------------------------------------------------------------------------
  // Inverse shift
  // --------------------------------------------------------------------------
  lane_delta_t                        back         [LANES][ROT_W+1] [Z];
  lane_delta_t                        back_q       [LANES][      Z];
  logic        [LANES-1:0]            back_valid_q;
  logic        [LANES-1:0][MAT_W-1:0] back_mat_q;

  always_comb begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) begin
      back[l][0] = lane_delta[l];
      for (int b = 0; b < ROT_W; b++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) begin
          back[l][b+1][z] = delta_shift[l][b] ? back[l][b][wrap(z+backward_step(b))] :
              back[l][b][z];
        end
      end
    end
  end

  always_ff @(posedge clk_back) begin
    /*verilator unroll_disable*/
    for (int l = 0; l < LANES; l++) back_q[l] <= back[l][ROT_W];
    back_valid_q <= delta_valid;
    back_mat_q   <= delta_mat;
  end

  // --------------------------------------------------------------------------
  // Column sums per matrix
  // --------------------------------------------------------------------------
  // The unmasked edges of one matrix in a column sit in adjacent lanes, so a
  // running sum that restarts at every change of matrix ends each run with
  // that matrix's sum.
  logic [   LANES-1:0]            joins;
  logic [NUM_MATS-1:0][LANES-1:0] run_end;

  always_comb begin
    joins = '0;
    for (int a = 0; a < GROUP_COLS; a++) begin
      for (int e = 1; e < MAX_COL_EDGES; e++) begin
        joins[a*MAX_COL_EDGES+e] = back_valid_q[a*MAX_COL_EDGES+e]
            && back_valid_q[a*MAX_COL_EDGES+e-1]
            && (back_mat_q[a*MAX_COL_EDGES+e] == back_mat_q[a*MAX_COL_EDGES+e-1]);
      end
    end
    for (int a = 0; a < GROUP_COLS; a++) begin
      for (int e = 0; e < MAX_COL_EDGES; e++) begin
        for (int m = 0; m < NUM_MATS; m++) begin
          run_end[m][a*MAX_COL_EDGES+e] = back_valid_q[a*MAX_COL_EDGES+e]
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
          if (joins[a*MAX_COL_EDGES+e]) begin
            run[a*MAX_COL_EDGES+e][z] = run[a*MAX_COL_EDGES+e][z] + run[a*MAX_COL_EDGES+e-1][z];
          end
        end
        for (int m = 0; m < NUM_MATS; m++) begin
          sum[m][a][z] = '0;
          for (int e = 0; e < MAX_COL_EDGES; e++) begin
            if (run_end[m][a*MAX_COL_EDGES+e]) begin
              sum[m][a][z] = sum[m][a][z] | run[a*MAX_COL_EDGES+e][z];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_sum) begin
    /*verilator unroll_disable*/
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int a = 0; a < GROUP_COLS; a++) begin
        /*verilator unroll_disable*/
        for (int z = 0; z < Z; z++) wb_delta[m][a*Z+z] <= sum[m][a][z];
      end
    end
  end

endmodule
