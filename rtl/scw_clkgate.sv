// ============================================================================
// scw_clkgate.sv : integrated clock gate wrapper
// ============================================================================

module scw_clkgate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );

endmodule
