// ============================================================================
// scw_enc_solve.sv : parity recursion and parity feedback
// ============================================================================

module scw_enc_solve
  import scw_pkg::*;
#(
    localparam int FB_LANES = GROUP_COLS * (MAX_COL_EDGES - 1)
) (
    input  logic                                     clk,
    input  logic                                     rst,
    input  logic                                     prepare,
    input  logic                                     go,
    input  logic         [           2:0]            rows,
    input  group_lanes_t                             lanes,
    input  logic         [  MAX_ROWS-1:0][    Z-1:0] sums,
    input  logic         [           1:0]            row_block,
    input  logic                                     term,
    input  logic         [           1:0]            feedback_room,
    output logic         [GROUP_COLS-1:0][    Z-1:0] parity,
    output logic         [GROUP_COLS-1:0]            parity_cols,
    output logic         [  FB_LANES-1:0]            fb_en,
    output logic         [  FB_LANES-1:0][      1:0] fb_acc,
    output logic         [  FB_LANES-1:0][ROW_W-1:0] fb_row,
    output logic         [  FB_LANES-1:0][    Z-1:0] fb_data
);

  localparam int STEPS = MAX_ROWS - 1;

  // --------------------------------------------------------------------------
  // B0 parity shifts
  // --------------------------------------------------------------------------
  // Row j owns column K+j, which sits at column rows_offset+j of group 5.
  logic [         1:0]              rows_offset;
  logic [MAX_ROWS-1:0][SHIFT_W-1:0] own_inverse;
  logic [MAX_ROWS-1:0][SHIFT_W-1:0] step_shift;
  logic [MAX_ROWS-1:0][SHIFT_W-1:0] own_inverse_q;
  logic [MAX_ROWS-1:0][SHIFT_W-1:0] step_shift_q;

  assign rows_offset = 2'(GROUP_COLS - int'(rows));

  // The column loop keeps every lane index constant and within the group.
  always_comb begin
    for (int j = 0; j < MAX_ROWS; j++) begin
      int own;
      int left;
      own  = 0;
      left = 0;
      for (int col = 0; col < GROUP_COLS; col++) begin
        if (col == j + int'(rows_offset)) begin
          own = int'(lanes[MAX_COL_EDGES*col].shift);
        end
      end
      for (int col = 1; col < GROUP_COLS; col++) begin
        if (j > 0 && col == j + int'(rows_offset)) begin
          left = int'(lanes[MAX_COL_EDGES*col-MAX_COL_EDGES+1].shift);
        end
      end
      own_inverse[j] = SHIFT_W'((own == 0) ? 0 : Z - own);
      step_shift[j]  = SHIFT_W'((left >= own) ? left - own : left - own + Z);
    end
  end

  // The tables of the position are in place a cycle before the solve, so the
  // shifts are taken then, off the path through the first rotation.
  always_ff @(posedge clk) begin
    if (prepare) begin
      own_inverse_q <= own_inverse;
      step_shift_q  <= step_shift;
    end
  end

  // --------------------------------------------------------------------------
  // First step
  // --------------------------------------------------------------------------
  logic [MAX_ROWS-1:0][Z-1:0] unshifted;

  for (genvar j = 0; j < MAX_ROWS; j++) begin : g_unshift
    scw_enc_rot u_rot (
        .din  (sums[j]),
        .shift(own_inverse_q[j]),
        .dout (unshifted[j])
    );
  end

  // --------------------------------------------------------------------------
  // Recursion, one row per cycle
  // --------------------------------------------------------------------------
  logic         [     STEPS:0]        stage;
  logic         [MAX_ROWS-1:0][Z-1:0] par;
  logic         [         2:0]        rows_q;
  logic         [         1:0]        offset_q;
  logic         [         1:0]        row_block_q;
  logic                               term_q;
  logic         [         1:0]        feedback_room_q;
  group_lanes_t                       lanes_q;
  logic         [         1:0]        step_row;
  logic         [       Z-1:0]        step_in;
  logic         [       Z-1:0]        step_out;

  always_comb begin
    step_row = 2'd1;
    for (int k = 1; k < STEPS; k++) begin
      if (stage[k]) step_row = 2'(k + 1);
    end
    step_in = par[step_row-1];
  end

  scw_enc_rot u_step_rot (
      .din  (step_in),
      .shift(step_shift_q[step_row]),
      .dout (step_out)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      stage <= '0;
    end else begin
      stage <= {stage[STEPS-1:0], go};
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      par             <= unshifted;
      rows_q          <= rows;
      offset_q        <= rows_offset;
      row_block_q     <= row_block;
      term_q          <= term;
      feedback_room_q <= feedback_room;
      lanes_q         <= lanes;
    end else if (|stage[STEPS-1:0] && int'(step_row) < int'(rows_q)) begin
      par[step_row] <= par[step_row] ^ step_out;
    end
  end

  // --------------------------------------------------------------------------
  // Parity columns of word 5
  // --------------------------------------------------------------------------
  always_comb begin
    for (int col = 0; col < GROUP_COLS; col++) begin
      logic [1:0] row;
      row              = 2'(col) - offset_q;
      parity_cols[col] = 2'(col) >= offset_q;
      parity[col]      = parity_cols[col] ? par[row] : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Feedback into row blocks t+1 to t+3
  // --------------------------------------------------------------------------
  // The first edge of a parity column is always its own B0 entry, so only
  // edges 1 to 3 can reach B1 to B3. A termination position feeds no row
  // block past the end of its chain, because the next chain has already
  // cleared the accumulators when the feedback lands.
  for (genvar col = 0; col < GROUP_COLS; col++) begin : g_fb_col
    for (genvar e = 1; e < MAX_COL_EDGES; e++) begin : g_fb_edge
      localparam int F = col * (MAX_COL_EDGES - 1) + e - 1;
      lane_t         lane;
      logic          lane_on;
      logic  [Z-1:0] rotated;

      assign lane = lanes_q[MAX_COL_EDGES*col+e];
      assign lane_on = lane.valid && lane.mat != 2'd0 && parity_cols[col] &&
          !(term_q && lane.mat > feedback_room_q);

      scw_enc_rot u_rot (
          .din  (parity[col]),
          .shift(lane.shift),
          .dout (rotated)
      );

      always_ff @(posedge clk) begin
        if (rst) begin
          fb_en[F] <= 1'b0;
        end else begin
          fb_en[F] <= stage[STEPS] && lane_on;
        end
        fb_data[F] <= rotated;
        fb_row[F]  <= lane.row;
        fb_acc[F]  <= row_block_q + lane.mat;
      end
    end
  end

endmodule
