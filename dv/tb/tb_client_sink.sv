// ============================================================================
// tb_client_sink.sv : RX client sink and delivery records
// ============================================================================

module tb_client_sink
  import scw_pkg::*;
  import tb_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input longint unsigned                cycle,
    input logic                           tvalid,
    input logic            [CLIENT_W-1:0] tdata,
    input logic                           tuser
);

  typedef struct {
    longint unsigned cycle;
    block_t          data;
    bit              tuser;
  } delivery_t;

  delivery_t       log            [$];
  int unsigned     count = 0;
  int unsigned     marked = 0;
  int unsigned     x_errors = 0;
  longint unsigned last_cycle = 0;
  bit              keep_log = 1;

  block_scoreboard sb;

  always @(posedge clk) begin
    if (!rst_n) begin
      // Outputs in reset are judged by the port rules
    end else if ($isunknown(tvalid)) begin
      x_errors++;
      $error("sink: m_axis_tvalid unknown at cycle %0d", cycle);
    end else if (tvalid) begin
      delivery_t entry;
      if ($isunknown(tdata) || $isunknown(tuser)) begin
        x_errors++;
        $error("sink: unknown data or tuser with a block at cycle %0d", cycle);
      end
      entry.cycle = cycle;
      entry.data  = tdata;
      entry.tuser = tuser;
      if (keep_log) log.push_back(entry);
      count++;
      if (tuser) marked++;
      last_cycle = cycle;
      if (sb != null) sb.add_received(tdata, tuser, cycle);
    end
  end

endmodule
