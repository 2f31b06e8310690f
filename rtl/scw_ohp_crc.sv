// ============================================================================
// scw_ohp_crc.sv : last-frame CRC check per coupling memory
// ============================================================================

module scw_ohp_crc
  import scw_pkg::*, scw_frame_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst,
    input  logic                 word_valid,
    input  logic                 word_first,
    input  logic                 word_last,
    input  logic [    POS_W-1:0] pos,
    input  logic [    MEM_W-1:0] memory,
    input  logic [          2:0] info_cols,
    input  logic [WORD_BITS-1:0] hard,
    // Residue of the CRC positions is zero, held until the next last one
    output logic                 crc_ok
);

  logic [POS_W-1:0] first_pos;
  logic [POS_W-1:0] last_pos;

  assign first_pos = crc_first_pos(memory);
  assign last_pos  = crc_last_pos(memory);

  typedef logic [CRC_W-1:0] crc_t;
  typedef crc_t [CRC_W-1:0] matrix_t;
  typedef logic [CRC_W-1:0][Z-1:0] column_matrix_t;

  // --------------------------------------------------------------------------
  // Transfer matrices
  // --------------------------------------------------------------------------
  // The CRC of the message with its own CRC appended leaves a zero register,
  // so the check runs over every information bit of the CRC positions.
  function automatic crc_t zero_step(input crc_t value);
    return {value[CRC_W-2:0], 1'b0} ^ (value[CRC_W-1] ? CRC_POLY : '0);
  endfunction

  // Row j holds the state bits that XOR into bit j after the given zero bits.
  function automatic matrix_t advance_matrix(input int bits);
    crc_t    columns[CRC_W];
    matrix_t rows;
    for (int k = 0; k < CRC_W; k++) begin
      columns[k] = crc_t'(1) << k;
      for (int n = 0; n < bits; n++) columns[k] = zero_step(columns[k]);
    end
    for (int j = 0; j < CRC_W; j++) begin
      for (int k = 0; k < CRC_W; k++) rows[j][k] = columns[k][j];
    end
    return rows;
  endfunction

  // Row j holds the column bits that XOR into bit j, from a zero register.
  function automatic column_matrix_t column_matrix();
    crc_t           effect;
    column_matrix_t rows;
    effect = CRC_POLY;
    for (int i = Z - 1; i >= 0; i--) begin
      for (int j = 0; j < CRC_W; j++) rows[j][i] = effect[j];
      effect = zero_step(effect);
    end
    return rows;
  endfunction

  localparam column_matrix_t COLUMN = column_matrix();
  localparam matrix_t ADVANCE1 = advance_matrix(Z);
  localparam matrix_t ADVANCE2 = advance_matrix(2 * Z);
  localparam matrix_t ADVANCE3 = advance_matrix(3 * Z);
  localparam matrix_t ADVANCE4 = advance_matrix(4 * Z);

  function automatic crc_t apply(input matrix_t rows, input crc_t value);
    crc_t result;
    for (int j = 0; j < CRC_W; j++) result[j] = ^(rows[j] & value);
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Column remainders
  // --------------------------------------------------------------------------
  crc_t       column_crc   [GROUP_COLS];
  logic [2:0] column_count;
  logic [2:0] column_ctl;

  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP_COLS; a++) begin
      for (int j = 0; j < CRC_W; j++) column_crc[a][j] <= ^(COLUMN[j] & hard[a*Z+:Z]);
    end
    column_count <= info_cols;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      column_ctl <= '0;
    end else begin
      column_ctl <= {
        word_valid && word_last && pos == last_pos,
        word_valid && word_first && pos == first_pos,
        word_valid && pos >= first_pos && pos <= last_pos
      };
    end
  end

  // --------------------------------------------------------------------------
  // Word remainder
  // --------------------------------------------------------------------------
  crc_t       word_crc;
  logic [2:0] word_count;
  logic [2:0] word_ctl;

  always_ff @(posedge clk) begin
    case (column_count)
      3'd1: word_crc <= column_crc[0];
      3'd2: word_crc <= apply(ADVANCE1, column_crc[0]) ^ column_crc[1];
      3'd3:
      word_crc <= apply(ADVANCE2, column_crc[0]) ^ apply(ADVANCE1, column_crc[1]) ^ column_crc[2];
      3'd4:
      word_crc <= apply(
          ADVANCE3, column_crc[0]
      ) ^ apply(
          ADVANCE2, column_crc[1]
      ) ^ apply(
          ADVANCE1, column_crc[2]
      ) ^ column_crc[3];
      default: word_crc <= '0;
    endcase
    word_count <= column_count;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      word_ctl <= '0;
    end else begin
      word_ctl <= column_ctl;
    end
  end

  // --------------------------------------------------------------------------
  // Register and result
  // --------------------------------------------------------------------------
  crc_t remainder;
  crc_t remainder_next;

  always_comb begin
    crc_t start;
    start = word_ctl[1] ? CRC_INIT : remainder;
    case (word_count)
      3'd1:    remainder_next = apply(ADVANCE1, start) ^ word_crc;
      3'd2:    remainder_next = apply(ADVANCE2, start) ^ word_crc;
      3'd3:    remainder_next = apply(ADVANCE3, start) ^ word_crc;
      3'd4:    remainder_next = apply(ADVANCE4, start) ^ word_crc;
      default: remainder_next = start;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      remainder <= CRC_INIT;
      crc_ok    <= 1'b0;
    end else if (word_ctl[0]) begin
      remainder <= remainder_next;
      if (word_ctl[2]) crc_ok <= remainder_next == '0;
    end
  end

endmodule
