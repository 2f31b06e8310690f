// ============================================================================
// scw_ram_1r1w.sv : one read, one write port RAM wrapper
// ============================================================================

module scw_ram_1r1w #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

  // --------------------------------------------------------------------------
  // Tile geometry
  // --------------------------------------------------------------------------
  // Deeper memories are stacked from 64-word tiles. The 128x64 macro has
  // 212 pins at the track pitch down one edge, which the router could not
  // reach without spacing faults.
  localparam int TILE_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam int TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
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

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Row decode
    // ------------------------------------------------------------------------
    logic [         FULL_ADDR_W-1:0]            waddr_full;
    logic [         FULL_ADDR_W-1:0]            raddr_full;
    logic [           ROW_SEL_W-1:0]            write_row;
    logic [           ROW_SEL_W-1:0]            read_row;
    logic [TILE_COLS*TILE_WIDTH-1:0]            wdata_full;
    logic [           TILE_ROWS-1:0][WIDTH-1:0] rdata_row;

    always_comb begin
      waddr_full = '0;
      raddr_full = '0;
      wdata_full = '0;
      waddr_full[ADDR_W-1:0] = waddr;
      raddr_full[ADDR_W-1:0] = raddr;
      wdata_full[WIDTH-1:0] = wdata;
    end

    if (TILE_ROWS > 1) begin : g_row_sel
      assign write_row = ROW_SEL_W'(waddr_full >> TILE_ADDR_W);
      assign read_row  = ROW_SEL_W'(raddr_full >> TILE_ADDR_W);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end


    // ------------------------------------------------------------------------
    // Tiles
    // ------------------------------------------------------------------------
    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic                   tile_we;
      logic                   tile_re;
      logic [TILE_ADDR_W-1:0] tile_waddr;
      logic [TILE_ADDR_W-1:0] tile_raddr;

      assign tile_we    = we && (write_row == ROW_SEL_W'(unsigned'(row)));
      assign tile_re    = re && (read_row == ROW_SEL_W'(unsigned'(row)));
      assign tile_waddr = waddr_full[TILE_ADDR_W-1:0];
      assign tile_raddr = raddr_full[TILE_ADDR_W-1:0];

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        // Pad bits past WIDTH are written as zero and never read.
        /* verilator lint_off UNUSEDSIGNAL */
        logic [TILE_WIDTH-1:0] tile_rdata;
        /* verilator lint_on UNUSEDSIGNAL */

        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_re),
              .wen_in   (tile_we),
              .raddr_in (tile_raddr),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(tile_rdata)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_re),
              .wen_in   (tile_we),
              .raddr_in (tile_raddr),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(tile_rdata)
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
        if (re) read_row_q <= read_row;
      end

      assign rdata = rdata_row[read_row_q];
    end else begin : g_read_one
      assign rdata = rdata_row[0];
    end

  end

endmodule
