// ============================================================================
// scw_txfrm_fifo.sv : client block FIFO with read-ahead queue
// ============================================================================

module scw_txfrm_fifo
  import scw_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst,
           scw_axis_if.dst                s_axis,
    output logic                          accept,
    input  logic                          pop,
    output logic           [CLIENT_W-1:0] head,
    output logic           [CLIENT_W-1:0] next,
    output logic           [         2:0] queued,
    output logic           [         6:0] stored
);

  localparam int PTR_W = $clog2(TX_FIFO_DEPTH);
  localparam int QUEUE_DEPTH = 4;

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------
  logic [   PTR_W-1:0] write_ptr;
  logic [   PTR_W-1:0] read_ptr;
  logic [         6:0] unread;
  logic                read_en;
  logic                read_pending;
  logic [CLIENT_W-1:0] read_data;

  assign s_axis.tready = !rst && stored < 7'(TX_FIFO_DEPTH);
  assign accept        = s_axis.tvalid && s_axis.tready;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      unread    <= '0;
    end else begin
      if (accept) write_ptr <= (write_ptr == PTR_W'(TX_FIFO_DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      if (read_en) read_ptr <= (read_ptr == PTR_W'(TX_FIFO_DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      stored <= stored + 7'(accept) - 7'(pop);
      unread <= unread + 7'(accept) - 7'(read_en);
    end
  end

  scw_ram_1r1w #(
      .DEPTH(TX_FIFO_DEPTH),
      .WIDTH(CLIENT_W)
  ) u_ram (
      .clk  (clk),
      .we   (accept),
      .waddr(write_ptr),
      .wdata(s_axis.tdata),
      .re   (read_en),
      .raddr(read_ptr),
      .rdata(read_data)
  );

  // --------------------------------------------------------------------------
  // Read-ahead queue
  // --------------------------------------------------------------------------
  // The gearbox reads the two oldest blocks directly from these registers.
  logic [QUEUE_DEPTH-1:0][CLIENT_W-1:0] queue;
  logic [            2:0]               after_pop;

  assign after_pop = queued - 3'(pop);
  assign read_en   = unread != '0 && (after_pop + 3'(read_pending)) < 3'(QUEUE_DEPTH);
  assign head      = queue[0];
  assign next      = queue[1];

  always_ff @(posedge clk) begin
    if (rst) begin
      queued       <= '0;
      read_pending <= 1'b0;
    end else begin
      queued       <= after_pop + 3'(read_pending);
      read_pending <= read_en;
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (read_pending && 3'(i) == after_pop) begin
        queue[i] <= read_data;
      end else if (pop && i < QUEUE_DEPTH - 1) begin
        queue[i] <= queue[i+1];
      end
    end
  end

  // The tuser bit of the client is not used on the transmit side.
  logic unused_tuser;
  assign unused_tuser = s_axis.tuser;

endmodule
