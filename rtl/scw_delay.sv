// ============================================================================
// scw_delay.sv : fixed delay line in a one-read, one-write RAM
// ============================================================================

module scw_delay #(
    parameter int DELAY = 2,
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             write_en,
    input  logic             read_en,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  localparam int DEPTH = 32;
  localparam int ADDR_W = $clog2(DEPTH);

  // The read is registered, so a word is read back DELAY-1 cycles after it
  // was written.
  localparam logic [ADDR_W-1:0] READ_BACK = ADDR_W'(DELAY - 1);

  // The address runs on in every cycle, also while neither port is enabled,
  // so every word keeps its delay. An output that was not read holds.
  logic [ADDR_W-1:0] write_ptr;
  logic [ADDR_W-1:0] read_ptr;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
    end else begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

  assign read_ptr = write_ptr - READ_BACK;

  scw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (write_en),
      .waddr(write_ptr),
      .wdata(in),
      .re   (read_en),
      .raddr(read_ptr),
      .rdata(out)
  );

endmodule
