// ============================================================================
// scw_ram_1p.sv : single-port RAM wrapper
// ============================================================================

module scw_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

  // --------------------------------------------------------------------------
  // Tile geometry
  // --------------------------------------------------------------------------
  localparam int TILE_DEPTH =
      (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 256) ? 256 : 2048;
  localparam int TILE_WIDTH =
      (TILE_DEPTH == 64) ? 256 :
      (TILE_DEPTH == 128) ? 64 :
      (TILE_DEPTH == 256) ? ((WIDTH >= 256) ? 256 : 32) : 39;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int FULL_ADDR_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;
  localparam int ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    // A write leaves rdata unchanged, as the macros do.
    always_ff @(posedge clk) begin
      if (ce && we) mem[addr] <= wdata;
      if (ce && !we) rdata <= mem[addr];
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Row decode
    // ------------------------------------------------------------------------
    logic [         FULL_ADDR_W-1:0]            addr_full;
    logic [           ROW_SEL_W-1:0]            row_sel;
    logic [TILE_COLS*TILE_WIDTH-1:0]            wdata_full;
    logic [           TILE_ROWS-1:0][WIDTH-1:0] rdata_row;

    always_comb begin
      addr_full = '0;
      wdata_full = '0;
      addr_full[ADDR_W-1:0] = addr;
      wdata_full[WIDTH-1:0] = wdata;
    end

    if (TILE_ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_SEL_W'(addr_full >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end


    // ------------------------------------------------------------------------
    // Tiles
    // ------------------------------------------------------------------------
    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic                   tile_ce;
      logic [TILE_ADDR_W-1:0] tile_addr;

      assign tile_ce   = ce && (row_sel == ROW_SEL_W'(unsigned'(row)));
      assign tile_addr = addr_full[TILE_ADDR_W-1:0];

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        // Pad bits past WIDTH are written as zero and never read.
        /* verilator lint_off UNUSEDSIGNAL */
        logic [TILE_WIDTH-1:0] tile_rdata;
        /* verilator lint_on UNUSEDSIGNAL */

        if (TILE_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (TILE_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (TILE_DEPTH == 256 && TILE_WIDTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (TILE_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end

        if ((col + 1) * TILE_WIDTH <= WIDTH) begin : g_full
          assign rdata_row[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;
        end else begin : g_part
          assign rdata_row[row][WIDTH-1:col*TILE_WIDTH] = tile_rdata[WIDTH-col*TILE_WIDTH-1:0];
        end
      end
    end

    // ------------------------------------------------------------------------
    // Read select
    // ------------------------------------------------------------------------
    if (TILE_ROWS > 1) begin : g_read_mux
      logic [ROW_SEL_W-1:0] read_row_q;

      // The select follows the read, so rdata holds between reads.
      always_ff @(posedge clk) begin
        if (ce && !we) read_row_q <= row_sel;
      end

      assign rdata = rdata_row[read_row_q];
    end else begin : g_read_one
      assign rdata = rdata_row[0];
    end

  end

endmodule
