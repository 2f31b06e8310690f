// ============================================================================
// scw_wctl_sva.sv : slot timer and frame rule assertions
// ============================================================================

module scw_wctl_sva
  import scw_pkg::*;
(
    input logic                       clk,
    input logic                       rst,
    input logic     [    PHASE_W-1:0] phase_q,
    input logic     [    PHASE_W-1:0] phase_lead_q,
    input logic                       resync,
    input logic                       rx_valid_q,
    input logic                       flush,
    input logic                       enter_valid,
    input logic     [    PHASE_W-1:0] enter_word,
    input logic                       frame_start,
    input logic                       term_point,
    input logic     [      MEM_W-1:0] frame_mem,
    input logic                       rx_valid,
    input logic     [ WORD_IDX_W-1:0] rx_word_idx,
    input logic     [            1:0] claim,
    input logic     [            1:0] slot_valid,
    input logic     [            1:0] in_use,
    /* verilator lint_off UNUSEDSIGNAL */
    input pos_tag_t                   tag_q,
    input rb_desc_t                   desc_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       arm_clear,
    input logic                       armed,
    input logic     [FRAME_IDX_W-1:0] arm_frame_idx,
    input logic     [FRAME_IDX_W-1:0] frame_idx
);

  localparam logic [FRAME_IDX_W-1:0] AHEAD_LATE = FRAME_IDX_W'(13);

  function automatic logic [PHASE_W-1:0] next_phase(logic [PHASE_W-1:0] phase);
    return (int'(phase) == NUM_PHASES - 1) ? '0 : phase + 1'b1;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  // Checks start with the first reset, before which the state is random
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  default disable iff (rst || !reset_seen);

  // Slot timer steps by one every cycle except right after a resync
  a_phase_range :
  assert property (int'(phase_q) < NUM_PHASES && int'(phase_lead_q) < NUM_PHASES);
  a_phase_step :
  assert property (!resync |=> phase_lead_q == next_phase($past(phase_lead_q)));
  a_phase_lead :
  assert property (1'b1 |=> phase_q == $past(phase_lead_q));

  // The timer changes its step only after a cycle without a word, which
  // flushed the window, so no valid record crosses a change of phase
  a_resync_gap :
  assert property (resync && rx_valid_q |=> phase_lead_q == next_phase($past(phase_lead_q)));

  // The timer only moves while no valid word or record is entering
  a_resync_idle :
  assert property (resync |-> !enter_valid && !tag_q.valid);
  a_enter_phase :
  assert property (enter_valid |-> enter_word == phase_q);

  // Claims are single, of valid slots, at frame starts only
  a_claim_onehot :
  assert property ($onehot0(claim));
  a_claim_valid :
  assert property ((claim & ~slot_valid) == '0);
  a_claim_start :
  assert property (claim != '0 |-> frame_start);
  a_claim_in_use :
  assert property (claim != '0 |=> (in_use & $past(claim)) == $past(claim));

  // Rule 5 runs as position 12 - M enters, with word 0 of the next frame at
  // the aligner under memory 3 and word 6 under memory 2
  a_term_memory :
  assert property (term_point |-> frame_mem == MEM_W'(MIN_MEMORY) || frame_mem == MEM_W'(MAX_MEMORY));
  a_term_next :
  assert property (term_point && rx_valid
                   |-> int'(rx_word_idx) == (MAX_MEMORY - int'(frame_mem)) * NUM_PHASES);

  // Records carry the memory of their frame, termination from position
  // 12 - M on, and the skips and masks of the first row blocks
  a_tag_memory :
  assert property (tag_q.valid |-> tag_q.memory == MEM_W'(MIN_MEMORY)
                   || tag_q.memory == MEM_W'(MAX_MEMORY));
  a_tag_term :
  assert property (tag_q.valid && tag_q.term
                   |-> int'(tag_q.pos) >= POS_PER_FRAME - int'(tag_q.memory));
  a_tag_last :
  assert property (tag_q.last_frame == tag_q.term);
  a_desc_skip :
  assert property (desc_q.valid && desc_q.skip |-> !tag_q.deliver
                   && int'(tag_q.pos) < int'(tag_q.memory));
  a_desc_masks :
  assert property (desc_q.valid |-> (!desc_q.mask_b1 || desc_q.mask_b2)
                   && (!desc_q.mask_b2 || desc_q.mask_b3)
                   && (!desc_q.mask_b3 || int'(tag_q.pos) < 3)
                   && (desc_q.mask_b1 == tag_q.chain_start));

  // Loss of lock clears the entry record and the arm
  a_flush_tag :
  assert property (flush |=> !tag_q.valid && !desc_q.valid);
  a_flush_arm :
  assert property (flush |=> !armed ##0 arm_clear);

  // A held arm never targets a frame that has already entered
  a_arm_ahead :
  assert property (armed |-> FRAME_IDX_W'(arm_frame_idx - frame_idx - 1'b1) < AHEAD_LATE);

endmodule

bind scw_wctl scw_wctl_sva u_wctl_sva (
    .clk          (clk),
    .rst          (rst),
    .phase_q      (phase_q),
    .phase_lead_q (phase_lead_q),
    .resync       (resync),
    .rx_valid_q   (rx_valid_q),
    .flush        (flush),
    .enter_valid  (enter_valid),
    .enter_word   (enter_word),
    .frame_start  (frame_start),
    .term_point   (term_point),
    .frame_mem    (frame_mem_q),
    .rx_valid     (rx.valid),
    .rx_word_idx  (rx.word_idx),
    .claim        (claim),
    .slot_valid   (cfg.slot_valid),
    .in_use       (rxctl.in_use),
    .tag_q        (tag_q),
    .desc_q       (desc_q),
    .arm_clear    (arm.clear),
    .armed        (rxctl.armed),
    .arm_frame_idx(arm_q.frame_idx),
    .frame_idx    (frame_idx_q)
);
