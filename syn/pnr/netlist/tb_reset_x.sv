// ============================================================================
// tb_reset_x.sv : control outputs known after reset from X
// ============================================================================

module tb_reset_x;

  import scw_pkg::*;
  import scw_regmap_pkg::*;

  localparam int HALF_CYCLE   = 1302;
  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 256;

  logic clk = 1'b0;
  logic rst_n;

  always #HALF_CYCLE clk = ~clk;

  // ==========================================================================
  // Design, idle controls and unknown data
  // ==========================================================================
  logic [  DATA_W-1:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;
  logic                s_axis_tready;
  logic [WORD_BITS-1:0] tx_data;
  logic                tx_valid;
  logic [ CLIENT_W-1:0] m_axis_tdata;
  logic                m_axis_tvalid;
  logic                m_axis_tuser;

  scw_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        ('x),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'bx),
      .pwdata       ('x),
      .pstrb        ('x),
      .pprot        ('x),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .s_axis_tdata ('x),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .tx_data      (tx_data),
      .tx_valid     (tx_valid),
      .rx_llr       ('x),
      .rx_valid     (1'b0),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tuser (m_axis_tuser),
      .scan_en      (1'b0)
  );

  // ==========================================================================
  // Reset, then watch the control outputs
  // ==========================================================================
  logic [6:0] controls;
  assign controls = {pready, pslverr, irq, s_axis_tready, tx_valid, m_axis_tvalid, m_axis_tuser};

  int errors = 0;

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Sampled just ahead of each rising edge, after the outputs settle
    repeat (WATCH_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        errors++;
        if (errors <= 10) begin
          $display("unknown control output at %0t: pready %b pslverr %b irq %b s_axis_tready %b tx_valid %b m_axis_tvalid %b m_axis_tuser %b",
                   $time, pready, pslverr, irq, s_axis_tready, tx_valid, m_axis_tvalid, m_axis_tuser);
        end
      end
    end

    if (errors == 0) begin
      $display("PASS reset_x: control outputs known for %0d cycles after reset", WATCH_CYCLES);
    end else begin
      $error("FAIL reset_x: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
