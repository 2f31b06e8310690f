// ============================================================================
// scw_top.sv : SC-LDPC FEC lane with flat ports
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

    // APB4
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

    // TX client
    input  logic [CLIENT_W-1:0]        s_axis_tdata,
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,

    // TX line
    output logic [WORD_BITS-1:0]       tx_data,
    output logic                       tx_valid,

    // RX line
    input  logic [WORD_BITS*LLR_W-1:0] rx_llr,
    input  logic                       rx_valid,

    // RX client
    output logic [CLIENT_W-1:0]        m_axis_tdata,
    output logic                       m_axis_tvalid,
    output logic                       m_axis_tuser,

    // Scan test
    input  logic                       scan_en
);

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  logic rst;
  logic tx_rst;
  logic rx_rst;

  scw_cfg_if    cfg ();
  scw_apb_if    apb ();
  scw_txctl_if  txctl ();
  scw_rxctl_if  rxctl ();
  scw_statrd_if snap ();
  scw_event_if  ev ();

  assign rst = ~rst_n;

  // Each path leaves its reset in the first cycle after CTRL clears it
  assign tx_rst = rst | cfg.tx_rst;
  assign rx_rst = rst | cfg.rx_rst;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  assign apb.paddr   = paddr;
  assign apb.psel    = psel;
  assign apb.penable = penable;
  assign apb.pwrite  = pwrite;
  assign apb.pwdata  = pwdata;
  assign apb.pstrb   = pstrb;
  assign apb.pprot   = pprot;
  assign prdata      = apb.prdata;
  assign pready      = apb.pready & rst_n;
  assign pslverr     = apb.pslverr;

  scw_regs #(
      .TX_PATH  (TX_PATH),
      .HISTOGRAM(HISTOGRAM)
  ) u_regs (
      .clk  (clk),
      .rst  (rst),
      .apb  (apb),
      .cfg  (cfg),
      .txctl(txctl),
      .rxctl(rxctl),
      .snap (snap),
      .irq  (irq)
  );

  // --------------------------------------------------------------------------
  // Transmit path
  // --------------------------------------------------------------------------
  scw_axis_if s_axis ();

  assign s_axis.tdata  = s_axis_tdata;
  assign s_axis.tvalid = s_axis_tvalid;
  assign s_axis.tuser  = 1'b0;
  // A port never takes or offers a transfer while the logic behind it is in reset
  assign s_axis_tready = s_axis.tready & ~tx_rst;

  if (TX_PATH) begin : g_tx
    scw_txword_if         info_word ();
    scw_txword_if         coded_word ();
    logic [WORD_BITS-1:0] tx_line_data;
    logic                 tx_line_valid;

    // The line word comes zeroed from a register whenever it is not valid, so
    // only the valid is gated by reset. Gating the data too put a path from
    // rst_n through 4Z output bits.
    assign tx_valid = tx_line_valid & ~tx_rst;
    assign tx_data  = tx_line_data;

    scw_txfrm u_txfrm (
        .clk     (clk),
        .rst     (tx_rst),
        .cfg     (cfg),
        .s_axis  (s_axis),
        .ctl     (txctl),
        .to_enc  (info_word),
        .from_enc(coded_word),
        .tx_data (tx_line_data),
        .tx_valid(tx_line_valid),
        .ev      (ev)
    );

    scw_enc u_enc (
        .clk(clk),
        .rst(tx_rst),
        .cfg(cfg),
        .in (info_word),
        .out(coded_word)
    );
  end else begin : g_no_tx
    // TX settings have no reader in a receive-only build
    logic tx_settings_unused;
    assign tx_settings_unused = ^{cfg.tx_en, cfg.tx_start_slot, txctl.arm, txctl.arm_slot,
                                  txctl.arm_lead};

    assign s_axis.tready      = 1'b0;
    assign tx_data            = '0;
    assign tx_valid           = 1'b0;
    assign ev.tx_block        = 1'b0;
    assign txctl.running      = 1'b0;
    assign txctl.active_slot  = 1'b0;
    assign txctl.pending      = 1'b0;
    assign txctl.pending_slot = 1'b0;
    assign txctl.countdown    = '0;
    assign txctl.chain_frames = '0;
    assign txctl.in_use       = '0;
    assign txctl.frame_start  = 1'b0;
    assign txctl.commit       = 1'b0;
    assign txctl.start_refused = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Receive path
  // --------------------------------------------------------------------------
  scw_rxword_if rx_word ();
  scw_arm_if    switch_arm ();
  scw_exit_if   exit_word ();
  scw_axis_if   m_axis ();

  scw_rxalign u_rxalign (
      .clk     (clk),
      .rst     (rx_rst),
      .cfg     (cfg),
      .rx_llr  (rx_llr),
      .rx_valid(rx_valid),
      .out     (rx_word),
      .rxctl   (rxctl),
      .ev      (ev)
  );

  scw_dec u_dec (
      .clk    (clk),
      .rst    (rx_rst),
      .scan_en(scan_en),
      .cfg    (cfg),
      .rx     (rx_word),
      .arm    (switch_arm),
      .exitp  (exit_word),
      .rxctl  (rxctl),
      .ev_exit(ev),
      .ev_wctl(ev)
  );

  scw_ohp u_ohp (
      .clk   (clk),
      .rst   (rx_rst),
      .cfg   (cfg),
      .exitp (exit_word),
      .arm   (switch_arm),
      .m_axis(m_axis),
      .rxctl (rxctl),
      .ev    (ev)
  );

  assign m_axis.tready = 1'b1;
  assign m_axis_tdata  = m_axis.tdata;
  assign m_axis_tvalid = m_axis.tvalid & ~rx_rst;
  assign m_axis_tuser  = m_axis.tuser;

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  scw_stat #(
      .HISTOGRAM(HISTOGRAM)
  ) u_stat (
      .clk (clk),
      .rst (rst),
      .ev  (ev),
      .snap(snap)
  );

endmodule
