// ============================================================================
// scw_rxalign_prbs.sv : PRBS31 descrambling pattern, one word a cycle
// ============================================================================

module scw_rxalign_prbs
  import scw_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst,
    input  logic                 restart,
    output logic [WORD_BITS-1:0] pattern
);

  localparam int PRBS_W = 31;
  localparam int TAP_HIGH = 30;
  localparam int TAP_LOW = 27;

  typedef logic [PRBS_W-1:0] prbs_state_t;
  typedef prbs_state_t [WORD_BITS-1:0] pattern_masks_t;
  typedef prbs_state_t [PRBS_W-1:0] state_masks_t;

  // --------------------------------------------------------------------------
  // Word transfer matrices
  // --------------------------------------------------------------------------
  // Each mask names the bits of the state at the start of a word that XOR
  // into one pattern bit, or into one bit of the next word's state.
  function automatic pattern_masks_t pattern_masks();
    state_masks_t   register;
    pattern_masks_t masks;
    for (int k = 0; k < PRBS_W; k++) register[k] = prbs_state_t'(1) << k;
    for (int i = 0; i < WORD_BITS; i++) begin
      masks[i] = register[TAP_HIGH] ^ register[TAP_LOW];
      for (int k = PRBS_W - 1; k > 0; k--) register[k] = register[k-1];
      register[0] = masks[i];
    end
    return masks;
  endfunction

  function automatic state_masks_t next_state_masks();
    state_masks_t register;
    prbs_state_t  feedback;
    for (int k = 0; k < PRBS_W; k++) register[k] = prbs_state_t'(1) << k;
    for (int i = 0; i < WORD_BITS; i++) begin
      feedback = register[TAP_HIGH] ^ register[TAP_LOW];
      for (int k = PRBS_W - 1; k > 0; k--) register[k] = register[k-1];
      register[0] = feedback;
    end
    return register;
  endfunction

  localparam pattern_masks_t PATTERN_MASK = pattern_masks();
  localparam state_masks_t NEXT_MASK = next_state_masks();

  function automatic prbs_state_t next_state(input prbs_state_t value);
    prbs_state_t bits;
    for (int k = 0; k < PRBS_W; k++) bits[k] = ^(value & NEXT_MASK[k]);
    return bits;
  endfunction

  // --------------------------------------------------------------------------
  // Word 0 constants
  // --------------------------------------------------------------------------
  // The alignment word is sent in clear, so its bits are taken out of the
  // first pattern although the sequence runs over them.
  function automatic logic [WORD_BITS-1:0] first_pattern();
    logic [WORD_BITS-1:0] bits;
    bits = '0;
    for (int i = AW_BITS; i < WORD_BITS; i++) bits[i] = ^(PRBS_SEED & PATTERN_MASK[i]);
    return bits;
  endfunction

  localparam logic [WORD_BITS-1:0] FIRST_PATTERN = first_pattern();
  localparam prbs_state_t SECOND_STATE = next_state(PRBS_SEED);

  // --------------------------------------------------------------------------
  // Generator
  // --------------------------------------------------------------------------
  prbs_state_t state;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= PRBS_SEED;
    end else if (restart) begin
      state <= SECOND_STATE;
    end else begin
      state <= next_state(state);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WORD_BITS; i++) begin
      pattern[i] <= restart ? FIRST_PATTERN[i] : ^(state & PATTERN_MASK[i]);
    end
  end

endmodule
