// ============================================================================
// scw_enc_rot.sv : cyclic rotation of one circulant
// ============================================================================

module scw_enc_rot
  import scw_pkg::*;
(
    input  logic [      Z-1:0] din,
    input  logic [SHIFT_W-1:0] shift,
    output logic [      Z-1:0] dout
);

  // Bit z of dout is bit (z + shift) mod Z of din, for a shift below Z
  logic [2*Z-1:0] doubled;

  assign doubled = {din, din};
  assign dout    = Z'(doubled >> shift);

endmodule
