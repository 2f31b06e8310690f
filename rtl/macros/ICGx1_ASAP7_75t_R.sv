// ============================================================================
// ICGx1_ASAP7_75t_R.sv : simulation model of the integrated clock gate cell
// ============================================================================

module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic enable_latched;

  // Transparent while the clock is low, so the enable settles before the edge
  always_latch begin
    if (!CLK) enable_latched = ENA | SE;
  end

  assign GCLK = CLK & enable_latched;

endmodule
