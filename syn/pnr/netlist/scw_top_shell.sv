// ============================================================================
// scw_top_shell.sv : scw_top around the synthesized top netlist
// ============================================================================

module scw_top
  import scw_pkg::*;
  import scw_regmap_pkg::*;
#(
    parameter bit TX_PATH   = 1'b1,
    parameter bit HISTOGRAM = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [ADDR_W-1:0]          paddr,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic [DATA_W-1:0]          pwdata,
    input  logic [3:0]                 pstrb,
    input  logic [2:0]                 pprot,
    output logic [DATA_W-1:0]          prdata,
    output logic                       pready,
    output logic                       pslverr,
    output logic                       irq,
    input  logic [CLIENT_W-1:0]        s_axis_tdata,
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,
    output logic [WORD_BITS-1:0]       tx_data,
    output logic                       tx_valid,
    input  logic [WORD_BITS*LLR_W-1:0] rx_llr,
    input  logic                       rx_valid,
    output logic [CLIENT_W-1:0]        m_axis_tdata,
    output logic                       m_axis_tvalid,
    output logic                       m_axis_tuser,
    input  logic                       scan_en
);

  // The netlist holds one set of options, and a testbench that asks for
  // another must not run against it unnoticed.
  if (TX_PATH != 1'b1 || HISTOGRAM != 1'b1) begin : g_options
    $fatal(1, "netlist built with TX_PATH = 1 and HISTOGRAM = 1");
  end

  scw_top_gates u_gates (.*);

endmodule
