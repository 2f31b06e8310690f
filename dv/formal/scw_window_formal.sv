// ============================================================================
// scw_window_formal.sv : window control and tag conveyor properties
// ============================================================================

module scw_window_formal
  import scw_pkg::*;
(
    input logic clk,
    input logic rst,

    // Register settings
    input logic        [           1:0][        2:0] rows,
    input logic        [           1:0][   MEM_W-1:0] memory,
    input lane_table_t [           1:0]              lanes,
    input logic        [           1:0]              slot_valid,
    input logic        [    ITER_W-1:0]              iters,
    input logic        [  OFFSET_W-1:0]              offset,
    input logic                                      early_stop,

    // Aligned words
    input logic                                      rx_valid,
    input llr_word_t                                 rx_llr,
    input logic        [WORD_IDX_W-1:0]              rx_word_idx,
    input logic                                      rx_aw_hit,
    input logic                                      rx_aw_polarity,
    input logic                                      rx_lock_start,

    // Voted arm
    input logic                                      arm_arm,
    input logic                                      arm_slot,
    input logic        [FRAME_IDX_W-1:0]             arm_frame_idx,

    // Processor write-back side, left free
    input logic        [    N_PROC-1:0]              wb_valid_in,
    input logic        [    N_PROC-1:0][PHASE_W-1:0] wb_phase_in,
    input delta_word_t [    N_PROC-1:0][ NUM_MATS-1:0] wb_delta_in,
    input logic        [    N_PROC-1:0]              sat_in
);

  localparam int WINDOW = N_STAGES;
  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int RELEASE_CYCLES = 5 * NUM_PHASES;

  typedef struct packed {
    pos_tag_t tag;
    rb_desc_t desc;
  } record_t;

  // ==========================================================================
  // Units
  // ==========================================================================
  scw_rxctl_if rxctl ();
  scw_entry_if entry ();
  scw_exit_if exitp ();

  logic                       rd_valid[N_PROC];
  logic        [ PHASE_W-1:0] rd_phase[N_PROC];
  post_word_t  [NUM_MATS-1:0] rd_post [N_PROC];
  rb_desc_t                   rd_desc [N_PROC];
  logic                       checking;
  logic                       loss;
  logic        [ PHASE_W-1:0] phase_q;
  logic                       slot_end;
  pos_tag_t                   window_tag [WINDOW];
  rb_desc_t                   window_desc[WINDOW];

  scw_window_harness u_harness (.*);

  logic loss_q;

  always @(posedge clk) loss_q <= loss;

  // ==========================================================================
  // Window schedule
  // ==========================================================================
  record_t entering;
  record_t leaving;

  assign entering = '{tag: entry.tag, desc: entry.desc};
  assign leaving  = '{tag: window_tag[WINDOW-1], desc: window_desc[WINDOW-1]};

  // ==========================================================================
  // Exit: every entered position leaves once, in order, WINDOW slots later
  // ==========================================================================
  always @(posedge clk) begin
    if (checking) begin
      exit_phase : assert (exitp.phase == phase_q);
      exit_valid : assert (exitp.valid == leaving.tag.valid);
      exit_record :
      assert (!leaving.tag.valid || (exitp.tag == leaving.tag && exitp.desc == leaving.desc));
    end
  end

  // ==========================================================================
  // Entry: one record per slot, frames in order, one slot per frame
  // ==========================================================================
  pos_tag_t               tag_q;
  record_t                last_q;
  logic                   chain_q;
  logic     [MEM_W-1:0]   claim_mem_q;
  logic                   same_frame;
  logic                   chain_frame;

  always @(posedge clk) begin
    tag_q <= entry.tag;
    if (rst || loss) last_q <= '0;
    else if (slot_end) last_q <= entering;
    if (rxctl.claim[1]) claim_mem_q <= memory[1];
    else if (rxctl.claim[0]) claim_mem_q <= memory[0];
  end

  always @(posedge clk) begin
    if (rst || loss) chain_q <= 1'b0;
    else if (slot_end && entering.tag.valid && entering.tag.pos == '0)
      chain_q <= entering.tag.chain_start;
  end

  assign same_frame  = entering.tag.valid && last_q.tag.valid && entering.tag.pos != '0;
  assign chain_frame = (entering.tag.pos == '0) ? entering.tag.chain_start : chain_q;

  function automatic logic follows(pos_tag_t prev, pos_tag_t next);
    if (int'(prev.pos) == POS_PER_FRAME - 1)
      return next.pos == '0 && next.frame_idx == prev.frame_idx + 1'b1;
    return next.pos == prev.pos + 1'b1 && next.frame_idx == prev.frame_idx;
  endfunction

  always @(posedge clk) begin
    if (checking) begin
      entry_held :
      assert (phase_q == PHASE_W'(1) || loss_q || entry.tag == tag_q
              || (!entry.tag.valid && !tag_q.valid));
      entry_desc :
      assert (entry.desc.valid == entry.tag.valid
              && (!entry.tag.valid || entry.desc.slot == entry.tag.slot));
      entry_pos : assert (!entry.tag.valid || int'(entry.tag.pos) < POS_PER_FRAME);
      entry_memory :
      assert (!entry.tag.valid || entry.tag.memory == MEM_W'(MIN_MEMORY)
              || entry.tag.memory == MEM_W'(MAX_MEMORY));
      entry_claim_memory :
      assert (phase_q != PHASE_W'(1) || !entry.tag.valid || entry.tag.pos != '0 || loss_q
              || entry.tag.memory == claim_mem_q);
      entry_term :
      assert (!entry.tag.valid || !entry.tag.term
              || int'(entry.tag.pos) >= POS_PER_FRAME - int'(entry.tag.memory));
      entry_last : assert (!entry.tag.valid || entry.tag.last_frame == entry.tag.term);
      entry_skip :
      assert (!entry.desc.valid || entry.desc.skip == (!entry.tag.deliver
              && int'(entry.tag.pos) < int'(entry.tag.memory)));
    end
    if (checking && slot_end && entering.tag.valid && last_q.tag.valid) begin
      entry_order : assert (follows(last_q.tag, entering.tag));
      entry_frame_slot : assert (entering.tag.pos == '0 || entering.tag.slot == last_q.tag.slot);
      entry_frame_memory :
      assert (entering.tag.pos == '0 || entering.tag.memory == last_q.tag.memory);
    end
    if (checking && slot_end && same_frame
        && int'(entering.tag.pos) > POS_PER_FRAME - int'(entering.tag.memory)) begin
      entry_term_span : assert (entering.tag.term == last_q.tag.term);
    end
    if (checking && slot_end && entering.desc.valid && (entering.tag.pos == '0 || same_frame)) begin
      entry_masks :
      assert (entering.desc.mask_b1 == (chain_frame && int'(entering.tag.pos) < 1)
              && entering.desc.mask_b2 == (chain_frame && int'(entering.tag.pos) < 2)
              && entering.desc.mask_b3 == (chain_frame && int'(entering.tag.pos) < 3));
    end
  end

  // ==========================================================================
  // Slot ownership
  // ==========================================================================
  logic [1:0] claim_q;
  logic [1:0] held;
  logic [1:0] held_q;
  logic [$clog2(RELEASE_CYCLES+1)-1:0] release_q[2];

  always @(posedge clk) claim_q <= rst ? 2'b00 : rxctl.claim;
  always @(posedge clk) held_q <= rst ? 2'b00 : held;

  // Cycles left of the hold after the last exit word of a slot
  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rst) release_q[s] <= '0;
      else if (exitp.valid && exitp.phase == PHASE_W'(LAST_PHASE) && int'(exitp.tag.slot) == s)
        release_q[s] <= RELEASE_CYCLES;
      else if (release_q[s] != '0) release_q[s] <= release_q[s] - 1'b1;
    end
  end

  always_comb begin
    held = claim_q;
    if (entry.tag.valid) held[entry.tag.slot] = 1'b1;
    for (int b = 0; b < WINDOW; b++) begin
      if (window_tag[b].valid) held[window_tag[b].slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (checking) begin
      claim_single : assert (rxctl.claim != 2'b11);
      claim_valid : assert ((rxctl.claim & ~slot_valid) == 2'b00);
      claim_record :
      assert (claim_q == 2'b00
              || (entry.tag.valid && entry.tag.pos == '0 && claim_q[entry.tag.slot]));
      record_claimed :
      assert (phase_q != PHASE_W'(1) || !entry.tag.valid || entry.tag.pos != '0 || loss_q
              || claim_q[entry.tag.slot]);
      slot_held : assert ((held & ~rxctl.in_use) == 2'b00);
      release_hold_0 : assert (release_q[0] == '0 || rxctl.in_use[0]);
      release_hold_1 : assert (release_q[1] == '0 || rxctl.in_use[1]);
      release_free_0 :
      assert (!rxctl.in_use[0] || held[0] || held_q[0] || release_q[0] != '0 || rxctl.armed);
      release_free_1 :
      assert (!rxctl.in_use[1] || held[1] || held_q[1] || release_q[1] != '0 || rxctl.armed);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(posedge clk) begin
    if (checking) begin
      leave : cover (exitp.valid && exitp.phase == PHASE_W'(LAST_PHASE));
      claim_slot1 : cover (rxctl.claim[1]);
      order_checked : cover (slot_end && entering.tag.valid && last_q.tag.valid);
      flush_window : cover (loss && window_tag[0].valid);
      term_memory3 :
      cover (slot_end && entering.tag.valid && entering.tag.term
             && int'(entering.tag.pos) == POS_PER_FRAME - MAX_MEMORY);
      switch_up :
      cover (slot_end && entering.tag.chain_start && last_q.tag.valid
             && entering.tag.memory == MEM_W'(MAX_MEMORY) && last_q.tag.memory == MEM_W'(MIN_MEMORY));
      switch_down :
      cover (slot_end && entering.tag.chain_start && last_q.tag.valid
             && entering.tag.memory == MEM_W'(MIN_MEMORY) && last_q.tag.memory == MEM_W'(MAX_MEMORY));
    end
  end

endmodule
