// ============================================================================
// rxalign_top.sv : aligner with its interfaces as plain ports
// ============================================================================

module rxalign_top
  import scw_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,

    // Configuration
    input  profile_t    [            1:0]    cfg_prof,
    input  logic        [            1:0]    cfg_slot_valid,
    input  logic        [     ITER_W-1:0]    cfg_iters,
    input  logic        [   OFFSET_W-1:0]    cfg_offset,
    input  logic                             cfg_tx_en,
    input  logic                             cfg_rx_en,
    input  logic                             cfg_tx_start_slot,
    input  logic                             cfg_tx_rst,
    input  logic                             cfg_rx_rst,

    // Line input
    input  logic        [WORD_BITS*LLR_W-1:0] rx_llr,
    input  logic                             rx_valid,

    // Aligned word
    output logic                             out_valid,
    output llr_word_t                        out_llr,
    output logic        [ WORD_IDX_W-1:0]    out_word_idx,
    output logic                             out_aw_hit,
    output logic                             out_aw_polarity,
    output logic                             out_lock_start,

    // Status and events
    output logic                             lock,
    output logic                             lock_loss,
    output logic                             ev_lock_gain,
    output logic                             ev_lock_loss,
    output logic                             ev_aw_miss,
    output logic                             ev_gap_word
);

  scw_cfg_if    cfg ();
  scw_rxword_if out ();
  scw_rxctl_if  rxctl ();
  scw_event_if  ev ();

  // Configuration
  assign cfg.prof          = cfg_prof;
  assign cfg.slot_valid    = cfg_slot_valid;
  assign cfg.iters         = cfg_iters;
  assign cfg.offset        = cfg_offset;
  assign cfg.tx_en         = cfg_tx_en;
  assign cfg.rx_en         = cfg_rx_en;
  assign cfg.tx_start_slot = cfg_tx_start_slot;
  assign cfg.tx_rst        = cfg_tx_rst;
  assign cfg.rx_rst        = cfg_rx_rst;

  // Outputs
  assign out_valid       = out.valid;
  assign out_llr         = out.llr;
  assign out_word_idx    = out.word_idx;
  assign out_aw_hit      = out.aw_hit;
  assign out_aw_polarity = out.aw_polarity;
  assign out_lock_start  = out.lock_start;
  assign lock            = rxctl.lock;
  assign lock_loss       = rxctl.lock_loss;
  assign ev_lock_gain    = ev.lock_gain;
  assign ev_lock_loss    = ev.lock_loss;
  assign ev_aw_miss      = ev.aw_miss;
  assign ev_gap_word     = ev.gap_word;

  scw_rxalign u_rxalign (
      .clk     (clk),
      .rst     (rst),
      .cfg     (cfg.unit),
      .rx_llr  (rx_llr),
      .rx_valid(rx_valid),
      .out     (out.src),
      .rxctl   (rxctl.align),
      .ev      (ev.align)
  );

endmodule
