// ============================================================================
// m31_miter.sv : window control outputs of original and faulted copy
// ============================================================================

module m31_miter
  import scw_pkg::*;
(
    input logic                          clk,
    input logic                          rst,
    input profile_t   [           1:0]   cfg_prof,
    input logic       [           1:0]   cfg_slot_valid,
    input logic       [    ITER_W-1:0]   cfg_iters,
    input logic       [  OFFSET_W-1:0]   cfg_offset,
    input logic                          rx_valid,
    input llr_word_t                     rx_llr,
    input logic       [WORD_IDX_W-1:0]   rx_word_idx,
    input logic                          rx_aw_hit,
    input logic                          rx_aw_polarity,
    input logic                          rx_lock_start,
    input logic                          arm_arm,
    input logic                          arm_slot,
    input logic       [FRAME_IDX_W-1:0]  arm_frame_idx,
    input logic       [           1:0]   entry_busy
);

  // --------------------------------------------------------------------------
  // Shared inputs
  // --------------------------------------------------------------------------
  scw_cfg_if    cfg ();
  scw_rxword_if rx ();

  assign cfg.prof           = cfg_prof;
  assign cfg.slot_valid     = cfg_slot_valid;
  assign cfg.iters          = cfg_iters;
  assign cfg.offset         = cfg_offset;
  assign cfg.tx_en          = 1'b0;
  assign cfg.rx_en          = 1'b1;
  assign cfg.tx_start_slot  = 1'b0;
  assign cfg.tx_rst         = 1'b0;
  assign cfg.rx_rst         = 1'b0;
  assign rx.valid           = rx_valid;
  assign rx.llr             = rx_llr;
  assign rx.word_idx        = rx_word_idx;
  assign rx.aw_hit          = rx_aw_hit;
  assign rx.aw_polarity     = rx_aw_polarity;
  assign rx.lock_start      = rx_lock_start;

  // --------------------------------------------------------------------------
  // Original and faulted units
  // --------------------------------------------------------------------------
  scw_arm_if   gold_arm ();
  scw_rxctl_if gold_rxctl ();
  scw_event_if gold_ev ();
  scw_entry_if gold_entry ();
  scw_arm_if   gate_arm ();
  scw_rxctl_if gate_rxctl ();
  scw_event_if gate_ev ();
  scw_entry_if gate_entry ();

  assign gold_arm.arm       = arm_arm;
  assign gold_arm.slot      = arm_slot;
  assign gold_arm.frame_idx = arm_frame_idx;
  assign gold_entry.busy    = entry_busy;
  assign gate_arm.arm       = arm_arm;
  assign gate_arm.slot      = arm_slot;
  assign gate_arm.frame_idx = arm_frame_idx;
  assign gate_entry.busy    = entry_busy;

  scw_wctl u_gold (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg.unit),
      .rx   (rx.dst),
      .arm  (gold_arm.wctl),
      .rxctl(gold_rxctl.wctl),
      .ev   (gold_ev.wctl),
      .entry(gold_entry.wctl)
  );

  scw_wctl_mutant u_gate (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg.unit),
      .rx   (rx.dst),
      .arm  (gate_arm.wctl),
      .rxctl(gate_rxctl.wctl),
      .ev   (gate_ev.wctl),
      .entry(gate_entry.wctl)
  );

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  always_comb begin
    if (reset_seen) begin
      assert (gold_arm.clear == gate_arm.clear);
      assert (gold_rxctl.in_use == gate_rxctl.in_use);
      assert (gold_rxctl.claim == gate_rxctl.claim);
      assert (gold_rxctl.running == gate_rxctl.running);
      assert (gold_rxctl.rx_slot == gate_rxctl.rx_slot);
      assert (gold_rxctl.armed == gate_rxctl.armed);
      assert (gold_rxctl.slot_invalid == gate_rxctl.slot_invalid);
      assert (gold_rxctl.unannounced == gate_rxctl.unannounced);
      assert (gold_ev.rx_switch == gate_ev.rx_switch);
      assert (gold_ev.unannounced == gate_ev.unannounced);
      assert (gold_entry.phase_lead == gate_entry.phase_lead);
      assert (gold_entry.flush == gate_entry.flush);
      assert (gold_entry.word == gate_entry.word);
      assert (gold_entry.chan_sign == gate_entry.chan_sign);
      assert (gold_entry.tag == gate_entry.tag);
      assert (gold_entry.desc == gate_entry.desc);
    end
  end

endmodule
