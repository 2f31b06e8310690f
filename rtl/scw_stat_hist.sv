// ============================================================================
// scw_stat_hist.sv : iteration histogram bins
// ============================================================================

module scw_stat_hist
  import scw_pkg::*;
  import scw_regmap_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             hist_valid,
    input  logic [   HIST_W-1:0]             hist_bin,
    input  logic                             take,
    input  logic                             clear,
    output logic [HIST_BINS-1:0][DATA_W-1:0] snapshot
);

  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_bin
    scw_stat_counter #(
        .WIDTH(DATA_W),
        .INC_W(1)
    ) u_bin (
        .clk     (clk),
        .rst     (rst),
        .inc     (hist_valid && hist_bin == HIST_W'(unsigned'(bin))),
        .take    (take),
        .clear   (clear),
        .snapshot(snapshot[bin])
    );
  end

endmodule
