// ============================================================================
// lint_dec.sv : flat-port wrapper for linting the decoder alone
// ============================================================================

module lint_dec
  import scw_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst,
    input  profile_t  [            1:0] prof,
    input  logic      [            1:0] slot_valid,
    input  logic      [     ITER_W-1:0] iters,
    input  logic      [   OFFSET_W-1:0] offset,
    input  logic                        early_stop,
    input  logic                        gate_open,
    input  logic                        scan_en,
    input  logic                        rx_valid,
    input  llr_word_t                   rx_llr,
    input  logic      [ WORD_IDX_W-1:0] rx_word_idx,
    input  logic                        rx_aw_hit,
    input  logic                        rx_aw_polarity,
    input  logic                        rx_lock_start,
    input  logic                        arm_arm,
    input  logic                        arm_slot,
    input  logic      [FRAME_IDX_W-1:0] arm_frame_idx,
    output logic                        arm_clear,
    output logic                        exit_valid,
    output logic      [    PHASE_W-1:0] exit_phase,
    output pos_tag_t                    exit_tag,
    output rb_desc_t                    exit_desc,
    output logic      [     HIST_W-1:0] exit_hist_bin,
    output logic      [      UPD_W-1:0] exit_updates,
    output logic      [  WORD_BITS-1:0] exit_hard,
    output logic      [  WORD_BITS-1:0] exit_zero,
    output logic      [  WORD_BITS-1:0] exit_chan_sign,
    output logic      [            1:0] in_use,
    output logic      [            1:0] claim,
    output logic                        running,
    output logic                        rx_slot,
    output logic                        armed,
    output logic                        slot_invalid,
    output logic                        unannounced,
    output logic                        ev_exit_valid,
    output logic      [   BITCNT_W-1:0] ev_corr_bits,
    output logic      [   BITCNT_W-1:0] ev_dec_bits,
    output logic                        ev_hist_valid,
    output logic      [     HIST_W-1:0] ev_hist_bin,
    output logic      [      UPD_W-1:0] ev_updates,
    output logic                        ev_rx_switch,
    output logic                        ev_unannounced
);

  scw_cfg_if cfg ();
  scw_rxword_if rx ();
  scw_arm_if arm ();
  scw_exit_if exitp ();
  scw_rxctl_if rxctl ();
  scw_event_if ev ();

  assign cfg.prof            = prof;
  assign cfg.slot_valid      = slot_valid;
  assign cfg.iters           = iters;
  assign cfg.offset          = offset;
  assign cfg.early_stop      = early_stop;
  assign cfg.gate_open       = gate_open;
  assign cfg.tx_en           = 1'b0;
  assign cfg.rx_en           = 1'b1;
  assign cfg.tx_start_slot   = 1'b0;
  assign cfg.tx_rst          = 1'b0;
  assign cfg.rx_rst          = 1'b0;
  assign rx.valid            = rx_valid;
  assign rx.llr              = rx_llr;
  assign rx.word_idx         = rx_word_idx;
  assign rx.aw_hit           = rx_aw_hit;
  assign rx.aw_polarity      = rx_aw_polarity;
  assign rx.lock_start       = rx_lock_start;
  assign arm.arm             = arm_arm;
  assign arm.slot            = arm_slot;
  assign arm.frame_idx       = arm_frame_idx;
  assign arm_clear           = arm.clear;
  assign exit_valid          = exitp.valid;
  assign exit_phase          = exitp.phase;
  assign exit_tag            = exitp.tag;
  assign exit_desc           = exitp.desc;
  assign exit_hist_bin       = exitp.hist_bin;
  assign exit_updates        = exitp.updates;
  assign exit_hard           = exitp.hard;
  assign exit_zero           = exitp.zero;
  assign exit_chan_sign      = exitp.chan_sign;
  assign in_use              = rxctl.in_use;
  assign claim               = rxctl.claim;
  assign running             = rxctl.running;
  assign rx_slot             = rxctl.rx_slot;
  assign armed               = rxctl.armed;
  assign slot_invalid        = rxctl.slot_invalid;
  assign unannounced         = rxctl.unannounced;
  assign ev_exit_valid       = ev.exit_valid;
  assign ev_corr_bits        = ev.corr_bits;
  assign ev_dec_bits         = ev.dec_bits;
  assign ev_hist_valid       = ev.hist_valid;
  assign ev_hist_bin         = ev.hist_bin;
  assign ev_updates          = ev.updates;
  assign ev_rx_switch        = ev.rx_switch;
  assign ev_unannounced      = ev.unannounced;

  // Driven by other units at the top level
  assign rxctl.lock          = 1'b0;
  assign rxctl.uncorrectable = 1'b0;
  assign rxctl.lock_loss     = 1'b0;
  assign ev.lock_gain        = 1'b0;
  assign ev.lock_loss        = 1'b0;
  assign ev.aw_miss          = 1'b0;
  assign ev.gap_word         = 1'b0;
  assign ev.uncorr_pos       = 1'b0;
  assign ev.rx_block         = 1'b0;
  assign ev.rx_marked        = 1'b0;
  assign ev.tx_block         = 1'b0;

  scw_dec u_dec (
      .clk    (clk),
      .rst    (rst),
      .scan_en(scan_en),
      .cfg    (cfg),
      .rx     (rx),
      .arm    (arm),
      .exitp  (exitp),
      .rxctl  (rxctl),
      .ev_exit(ev),
      .ev_wctl(ev)
  );

endmodule
