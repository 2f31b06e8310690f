// ============================================================================
// scw_txfrm_line.sv : line scrambler and line word delay
// ============================================================================

module scw_txfrm_line
  import scw_pkg::*;
#(
    parameter int LINE_DELAY = 31
) (
    input  logic                             clk,
    input  logic                             rst,
           scw_txword_if.dst                 from_enc,
    output logic             [WORD_BITS-1:0] tx_data,
    output logic                             tx_valid,
    output logic                             tx_first
);

  localparam int PRBS_W = 31;
  localparam int DEPTH = 32;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int LATENCY = LINE_DELAY + 3;

  if (LINE_DELAY < 1 || LINE_DELAY > DEPTH - 1) begin : g_bad_delay
    $error("line delay %0d does not fit the delay RAM", LINE_DELAY);
  end

  // --------------------------------------------------------------------------
  // PRBS31 over one word
  // --------------------------------------------------------------------------
  // Each word takes 4Z sequence bits, so the generator is unrolled into two
  // constant matrices over its state: one for the word bits and one for the
  // state 4Z steps on.
  typedef logic [WORD_BITS-1:0][PRBS_W-1:0] bit_matrix_t;
  typedef logic [PRBS_W-1:0][PRBS_W-1:0] state_matrix_t;

  function automatic bit_matrix_t prbs_bits_matrix();
    state_matrix_t s;
    bit_matrix_t m;
    logic [PRBS_W-1:0] b;
    for (int k = 0; k < PRBS_W; k++) s[k] = PRBS_W'(1) << k;
    for (int i = 0; i < WORD_BITS; i++) begin
      b    = s[30] ^ s[27];
      m[i] = b;
      for (int k = PRBS_W - 1; k > 0; k--) s[k] = s[k-1];
      s[0] = b;
    end
    return m;
  endfunction

  function automatic state_matrix_t prbs_state_matrix();
    state_matrix_t s;
    logic [PRBS_W-1:0] b;
    for (int k = 0; k < PRBS_W; k++) s[k] = PRBS_W'(1) << k;
    for (int i = 0; i < WORD_BITS; i++) begin
      b = s[30] ^ s[27];
      for (int k = PRBS_W - 1; k > 0; k--) s[k] = s[k-1];
      s[0] = b;
    end
    return s;
  endfunction

  localparam bit_matrix_t PRBS_BITS = prbs_bits_matrix();
  localparam state_matrix_t PRBS_STEP = prbs_state_matrix();

  // --------------------------------------------------------------------------
  // Scrambler
  // --------------------------------------------------------------------------
  logic                 frame_first;
  logic [   PRBS_W-1:0] prbs_state;
  logic [   PRBS_W-1:0] prbs_now;
  logic [WORD_BITS-1:0] prbs_word;
  logic [WORD_BITS-1:0] scrambled;

  assign frame_first = from_enc.pos == '0 && from_enc.phase == '0;
  assign prbs_now    = frame_first ? PRBS_SEED : prbs_state;

  always_comb begin
    for (int i = 0; i < WORD_BITS; i++) begin
      prbs_word[i] = ^(PRBS_BITS[i] & prbs_now);
    end
    // The alignment word goes out in clear.
    if (frame_first) prbs_word[AW_BITS-1:0] = '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      prbs_state <= PRBS_SEED;
    end else if (from_enc.valid) begin
      for (int k = 0; k < PRBS_W; k++) prbs_state[k] <= ^(PRBS_STEP[k] & prbs_now);
    end
    scrambled <= from_enc.data ^ prbs_word;
  end

  // --------------------------------------------------------------------------
  // Delay to the frame-start lead
  // --------------------------------------------------------------------------
  logic [PTR_W-1:0] write_ptr;
  logic [WORD_BITS-1:0] delayed;
  logic [LATENCY-1:0] valid_pipe;
  logic [LATENCY-1:0] first_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr  <= '0;
      valid_pipe <= '0;
      first_pipe <= '0;
    end else begin
      write_ptr  <= write_ptr + 1'b1;
      valid_pipe <= {valid_pipe[LATENCY-2:0], from_enc.valid};
      first_pipe <= {first_pipe[LATENCY-2:0], from_enc.valid && frame_first};
    end
  end

  scw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_BITS)
  ) u_delay (
      .clk  (clk),
      .we   (1'b1),
      .waddr(write_ptr),
      .wdata(scrambled),
      .re   (1'b1),
      .raddr(write_ptr - PTR_W'(LINE_DELAY)),
      .rdata(delayed)
  );

  always_ff @(posedge clk) begin
    tx_data <= valid_pipe[LATENCY-2] ? delayed : '0;
  end

  assign tx_valid = valid_pipe[LATENCY-1] && !rst;
  assign tx_first = first_pipe[LATENCY-1] && !rst;

  // Only the word valid and its place in the frame matter here.
  logic unused_tags;
  assign unused_tags = ^{from_enc.slot, from_enc.chain_start, from_enc.term};

endmodule
