// ============================================================================
// regs_lint_top.sv : lint wrapper for the register block
// ============================================================================

module regs_lint_top
  import scw_pkg::*;
  import scw_regmap_pkg::*;
#(
    parameter bit TX_PATH   = 1,
    parameter bit HISTOGRAM = 1
) (
    input  logic                                                         clk,
    input  logic                                                         rst,
    input  logic [ADDR_W+DATA_W+45+(NUM_CNT_WORDS+HIST_BINS)*DATA_W-1:0] stim,
    output logic                                                         sink,
    output logic                                                         irq
);

  scw_apb_if apb ();
  scw_cfg_if cfg ();
  scw_txctl_if txctl ();
  scw_rxctl_if rxctl ();
  scw_statrd_if snap ();

  // Inputs from the wrapper port, 10 APB control, 21 TX and 14 RX bits
  assign {apb.paddr, apb.pwdata, apb.psel, apb.penable, apb.pwrite, apb.pstrb, apb.pprot,
          txctl.running, txctl.active_slot, txctl.pending, txctl.countdown, txctl.chain_frames,
          txctl.in_use, txctl.pending_slot, txctl.frame_start, txctl.commit, txctl.start_refused,
          rxctl.in_use, rxctl.claim, rxctl.arm_pending, rxctl.lock, rxctl.running, rxctl.rx_slot,
          rxctl.armed, rxctl.slot_invalid, rxctl.unannounced, rxctl.uncorrectable, rxctl.lock_loss,
          snap.cnt, snap.hist} = stim;

  // Outputs folded into one port
  assign sink = ^{apb.prdata, apb.pready, apb.pslverr, cfg.prof, cfg.slot_valid, cfg.iters,
                  cfg.offset, cfg.early_stop, cfg.gate_open, cfg.tx_en, cfg.rx_en, cfg.tx_start_slot, cfg.tx_rst,
                  cfg.rx_rst, txctl.arm, txctl.arm_slot, txctl.arm_lead, snap.take, snap.clear};

  scw_regs #(
      .TX_PATH  (TX_PATH),
      .HISTOGRAM(HISTOGRAM)
  ) u_regs (
      .clk  (clk),
      .rst  (rst),
      .apb  (apb.completer),
      .cfg  (cfg.regs),
      .txctl(txctl.regs),
      .rxctl(rxctl.regs),
      .snap (snap.regs),
      .irq  (irq)
  );

endmodule
