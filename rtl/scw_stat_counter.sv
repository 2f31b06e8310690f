// ============================================================================
// scw_stat_counter.sv : saturating event counter with snapshot
// ============================================================================

module scw_stat_counter #(
    parameter int WIDTH = 32,
    parameter int INC_W = 1
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [INC_W-1:0] inc,
    input  logic             take,
    input  logic             clear,
    output logic [WIDTH-1:0] snapshot
);

  logic [WIDTH-1:0] count;
  logic [  WIDTH:0] sum;
  logic [WIDTH-1:0] saturated;

  assign sum       = {1'b0, count} + (WIDTH + 1)'(inc);
  assign saturated = sum[WIDTH] ? '1 : sum[WIDTH-1:0];

  // The event of the snapshot cycle stays in the live count, cleared or not.
  always_ff @(posedge clk) begin
    if (rst) begin
      count    <= '0;
      snapshot <= '0;
    end else begin
      if (take) snapshot <= count;
      count <= (take && clear) ? WIDTH'(inc) : saturated;
    end
  end

endmodule
