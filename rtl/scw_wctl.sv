// ============================================================================
// scw_wctl.sv : slot timer, window entry and frame rules
// ============================================================================

module scw_wctl
  import scw_pkg::*, scw_frame_pkg::*;
(
    input logic clk,
    input logic rst,

    scw_cfg_if.unit   cfg,
    scw_rxword_if.dst rx,
    scw_arm_if.wctl   arm,
    scw_rxctl_if.wctl rxctl,
    scw_event_if.wctl ev,
    scw_entry_if.wctl entry
);

  localparam int DELAY = ENTRY_DELAY;

  typedef struct packed {
    logic                  valid;
    logic [WORD_IDX_W-1:0] word_idx;
    logic                  aw_hit;
    logic                  aw_polarity;
    logic                  lock_start;
  } side_t;

  typedef struct packed {
    logic                   valid;
    logic                   slot;
    logic [FRAME_IDX_W-1:0] frame_idx;
  } arm_t;

  // Position in frame and word in position of a frame word index
  function automatic logic [POS_W-1:0] word_pos(logic [WORD_IDX_W-1:0] word_idx);
    logic [POS_W-1:0] pos;
    pos = '0;
    for (int p = 1; p < POS_PER_FRAME; p++) begin
      if (word_idx >= WORD_IDX_W'(unsigned'(p * NUM_PHASES))) pos = POS_W'(unsigned'(p));
    end
    return pos;
  endfunction

  function automatic logic [PHASE_W-1:0] word_phase(logic [WORD_IDX_W-1:0] word_idx);
    return PHASE_W'(word_idx - WORD_IDX_W'(word_pos(word_idx)) * NUM_PHASES[WORD_IDX_W-1:0]);
  endfunction

  function automatic logic [PHASE_W-1:0] phase_add(logic [PHASE_W-1:0] phase,
                                                   logic [PHASE_W-1:0] step);
    logic [PHASE_W:0] sum;
    sum = {1'b0, phase} + {1'b0, step};
    if (sum >= NUM_PHASES[PHASE_W:0]) sum = sum - NUM_PHASES[PHASE_W:0];
    return sum[PHASE_W-1:0];
  endfunction

  // ==========================================================================
  // Loss of lock
  // ==========================================================================
  logic rx_valid_q;
  logic flush;

  always_ff @(posedge clk) begin
    if (rst) rx_valid_q <= 1'b0;
    else rx_valid_q <= rx.valid;
  end

  // Cleared in the first cycle without a word, so nothing from the lost lock
  // is seen at the exit from the next cycle on.
  assign flush = rx_valid_q && !rx.valid;

  // ==========================================================================
  // Slot timer
  // ==========================================================================
  // The timer is phased to the aligned words. It can only step out of line at
  // a lock start, after the window has been flushed.
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] phase_lead_q;
  logic [PHASE_W-1:0] rx_phase;
  logic               resync;

  assign rx_phase = word_phase(rx.word_idx);
  assign resync   = rx.valid && (rx_phase != phase_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      phase_q      <= '0;
      phase_lead_q <= PHASE_W'(1);
    end else begin
      phase_q <= phase_lead_q;
      phase_lead_q <= resync ? phase_add(
          rx_phase, PHASE_W'(2)
      ) : phase_add(
          phase_lead_q, PHASE_W'(1)
      );
    end
  end

  assign entry.phase_lead = phase_lead_q;

  // ==========================================================================
  // Entry delay
  // ==========================================================================
  // Registers rather than RAM, because each macro port moves at most 64 bits
  // and a macro would be filled to 18 of its 32 words.
  side_t     side_q    [DELAY];
  llr_word_t llr_q     [DELAY];
  llr_word_t delay_llr;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < DELAY; d++) side_q[d] <= '0;
    end else begin
      side_q[0] <= '{
          valid: rx.valid && !flush,
          word_idx: rx.word_idx,
          aw_hit: rx.aw_hit,
          aw_polarity: rx.aw_polarity,
          lock_start: rx.lock_start
      };
      for (int d = 1; d < DELAY; d++) begin
        side_q[d]       <= side_q[d-1];
        side_q[d].valid <= side_q[d-1].valid && !flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    llr_q[0] <= rx.llr;
    for (int d = 1; d < DELAY; d++) llr_q[d] <= llr_q[d-1];
  end

  assign delay_llr = llr_q[DELAY-1];

  // ==========================================================================
  // Entering word
  // ==========================================================================
  side_t               enter;
  logic                enter_valid;
  logic  [  POS_W-1:0] enter_pos;
  logic  [PHASE_W-1:0] enter_word;
  logic                frame_start;
  logic                term_point;
  logic  [  MEM_W-1:0] frame_mem_q;
  logic  [  POS_W-1:0] term_pos;

  assign enter       = side_q[DELAY-1];
  assign enter_valid = enter.valid && !flush;
  assign enter_pos   = word_pos(enter.word_idx);
  assign enter_word  = word_phase(enter.word_idx);
  assign frame_start = enter_valid && (enter.word_idx == '0);
  assign term_pos    = term_first_pos(frame_mem_q);
  assign term_point  = enter_valid && (enter_pos == term_pos) && (enter_word == '0);

  // ==========================================================================
  // Arm
  // ==========================================================================
  arm_t arm_q;
  arm_t arm_seen;
  logic arm_take;
  // An arm is visible in the cycle it arrives
  assign arm_seen = arm_take ? '{valid: 1'b1, slot: arm.slot, frame_idx: arm.frame_idx} : arm_q;

  // ==========================================================================
  // Frame rules
  // ==========================================================================
  logic [FRAME_IDX_W-1:0] frame_idx_q;
  logic                   frame_slot_q;
  logic                   frame_valid_q;
  logic                   frame_priming_q;
  logic                   frame_chain_q;
  logic                   frame_term_q;

  logic [FRAME_IDX_W-1:0] new_idx;
  logic                   new_arm_hit;
  logic                   new_slot;
  logic                   new_valid;
  logic                   new_priming;
  logic                   new_chain;
  logic                   new_announced;
  logic [      MEM_W-1:0] new_mem;

  assign new_idx = enter.lock_start ? '0 : frame_idx_q + 1'b1;
  assign new_arm_hit = arm_seen.valid && (arm_seen.frame_idx == new_idx);
  assign new_slot = enter.aw_hit ? enter.aw_polarity : new_arm_hit ? arm_seen.slot : frame_slot_q;
  assign new_valid = cfg.slot_valid[new_slot];
  assign new_priming = enter.lock_start || !frame_valid_q;
  assign new_chain = new_valid && !new_priming && (new_slot != frame_slot_q);
  assign new_announced = new_arm_hit && (arm_seen.slot == new_slot);
  assign new_mem = MEM_W'(frame_memory(cfg.prof[new_slot].memory));

  // Termination, from the rule 1 slot of the next frame, as position 12 - M
  // enters. The aligner then delivers word 0 of that frame under memory 3 and
  // its word 6 under memory 2, and every word carries the frame's AW result.
  // The AW result goes straight from the aligner register to the known-zero
  // select of the entering word.
  logic next_arm_hit;
  logic next_slot;
  logic term_new;

  assign next_arm_hit = arm_seen.valid && (arm_seen.frame_idx == frame_idx_q + 1'b1);
  assign next_slot    = rx.aw_hit ? rx.aw_polarity : next_arm_hit ? arm_seen.slot : frame_slot_q;
  assign term_new     = rx.valid && (next_slot != frame_slot_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_idx_q     <= '0;
      frame_slot_q    <= 1'b0;
      frame_valid_q   <= 1'b0;
      frame_priming_q <= 1'b0;
      frame_chain_q   <= 1'b0;
      frame_term_q    <= 1'b0;
      frame_mem_q     <= MEM_W'(MIN_MEMORY);
    end else if (flush) begin
      frame_valid_q <= 1'b0;
      frame_term_q  <= 1'b0;
    end else if (frame_start) begin
      frame_idx_q     <= new_idx;
      frame_slot_q    <= new_slot;
      frame_valid_q   <= new_valid;
      frame_priming_q <= new_priming;
      frame_chain_q   <= new_chain;
      frame_term_q    <= 1'b0;
      frame_mem_q     <= new_mem;
    end else if (term_point) begin
      frame_term_q <= term_new;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      arm_q <= '0;
    end else begin
      arm_q <= arm_seen;
      if (frame_start && new_arm_hit) arm_q.valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Decoder settings
  // ==========================================================================
  // The DEC values are taken one slot before word 0 enters, because a write
  // is timed from the closing word of word 0 plus the 18-cycle entry delay,
  // and the aligner adds one more slot ahead of that delay.
  typedef struct packed {
    logic [ITER_W-1:0]   iters;
    logic [OFFSET_W-1:0] offset;
    logic                early_stop;
  } settings_t;

  settings_t settings;
  settings_t settings_q[NUM_PHASES];

  assign settings = '{iters: cfg.iters, offset: cfg.offset, early_stop: cfg.early_stop};

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < NUM_PHASES; d++) settings_q[d] <= settings;
    end else begin
      settings_q[0] <= settings;
      for (int d = 1; d < NUM_PHASES; d++) settings_q[d] <= settings_q[d-1];
    end
  end

  // ==========================================================================
  // Entry word and record
  // ==========================================================================
  logic                   cur_slot;
  logic                   cur_valid;
  logic                   cur_priming;
  logic                   cur_chain;
  logic [FRAME_IDX_W-1:0] cur_idx;
  logic                   cur_term;
  logic [      MEM_W-1:0] cur_mem;
  logic [ GROUP_COLS-1:0] info_col;
  logic [            2:0] rows;

  assign cur_slot    = frame_start ? new_slot : frame_slot_q;
  assign cur_valid   = frame_start ? new_valid : frame_valid_q;
  assign cur_priming = frame_start ? new_priming : frame_priming_q;
  assign cur_chain   = frame_start ? new_chain : frame_chain_q;
  assign cur_idx     = frame_start ? new_idx : frame_idx_q;
  assign cur_mem     = frame_start ? new_mem : frame_mem_q;
  assign cur_term    = (enter_pos >= term_pos) && (term_point ? term_new : frame_term_q);
  assign rows        = cfg.prof[cur_slot].rows;

  // Information columns of the entering word, K = 24 - rows
  always_comb begin
    for (int a = 0; a < GROUP_COLS; a++) begin
      info_col[a] = int'(enter_word) * GROUP_COLS + a < NUM_COLS - int'(rows);
    end
  end

  // Termination information bits enter as known zeros
  post_word_t word_d;
  post_word_t word_q;

  always_comb begin
    for (int b = 0; b < WORD_BITS; b++) begin
      if (cur_term && info_col[b/Z]) word_d[b] = post_t'(KNOWN_ZERO_POST);
      else word_d[b] = post_t'(delay_llr[b]);
      entry.chan_sign[b] = (delay_llr[b] < 0);
    end
  end

  // The entering word is registered here as cell 0 of the conveyor, because
  // its known-zero select takes the AW result and arm of the same cycle.
  always_ff @(posedge clk) word_q <= word_d;

  assign entry.word = word_q;

  pos_tag_t tag_q;
  rb_desc_t desc_q;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      tag_q  <= '0;
      desc_q <= '0;
    end else if (phase_q == '0) begin
      tag_q <= '{
          valid: enter_valid && cur_valid,
          slot: cur_slot,
          deliver: enter_valid && cur_valid && !cur_priming,
          term: enter_valid && cur_term,
          last_frame: enter_valid && cur_term,
          chain_start: enter_valid && cur_chain && (enter_pos == '0),
          memory: cur_mem,
          frame_idx: cur_idx,
          pos: enter_pos
      };
      desc_q <= '{
          valid: enter_valid && cur_valid,
          slot: cur_slot,
          skip: cur_priming && (enter_pos < POS_W'(cur_mem)),
          mask_b1: cur_chain && (enter_pos == '0),
          mask_b2: cur_chain && (int'(enter_pos) < 2),
          mask_b3: cur_chain && (int'(enter_pos) < 3),
          iters: settings_q[NUM_PHASES-1].iters,
          offset: settings_q[NUM_PHASES-1].offset,
          early_stop: settings_q[NUM_PHASES-1].early_stop,
          prev_sat: 1'b0,
          stop: 1'b0
      };
    end
  end

  assign entry.tag   = tag_q;
  assign entry.desc  = desc_q;
  assign entry.flush = flush;


  // ==========================================================================
  // Status and events
  // ==========================================================================
  logic [1:0] claim;
  logic [1:0] claim_q;
  logic       running_q;
  logic       rx_slot_q;
  logic       slot_invalid_q;
  logic       switch_q;
  logic       unannounced_q;
  logic       clear_q;

  always_comb begin
    claim = '0;
    if (frame_start && new_valid) claim[new_slot] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      claim_q        <= '0;
      running_q      <= 1'b0;
      rx_slot_q      <= 1'b0;
      slot_invalid_q <= 1'b0;
      switch_q       <= 1'b0;
      unannounced_q  <= 1'b0;
      clear_q        <= 1'b0;
    end else begin
      claim_q        <= claim;
      slot_invalid_q <= frame_start && !new_valid;
      switch_q       <= frame_start && new_chain;
      unannounced_q  <= frame_start && new_chain && !new_announced;
      clear_q        <= flush;
      if (frame_start) running_q <= new_valid;
      if (frame_start) rx_slot_q <= new_slot;
    end
  end

  assign rxctl.claim        = claim;
  assign rxctl.running      = running_q && rx.valid;
  assign rxctl.rx_slot      = rx_slot_q;
  assign rxctl.armed        = arm_q.valid;
  assign rxctl.slot_invalid = slot_invalid_q;
  assign rxctl.unannounced  = unannounced_q;

  assign ev.rx_switch       = switch_q;
  assign ev.unannounced     = unannounced_q;

  assign arm.clear          = clear_q;

  // Slots in use: window records, the entering position, the arm and a claim
  // made in the previous cycle, which the records show one cycle later
  always_comb begin
    rxctl.in_use = entry.busy | claim_q;
    if (tag_q.valid) rxctl.in_use[tag_q.slot] = 1'b1;
    if (arm_q.valid) rxctl.in_use[arm_q.slot] = 1'b1;
  end

  // ==========================================================================
  // Late arms
  // ==========================================================================
  // An arm whose frame has already entered is dropped rather than held for
  // the next frame of the same index. Targets 13 to 15 frames ahead of the
  // next frame to enter count as entered.
  localparam logic [FRAME_IDX_W-1:0] ARM_AHEAD_LATE = FRAME_IDX_W'(13);

  logic [FRAME_IDX_W-1:0] arm_ahead;

  assign arm_ahead = arm.frame_idx - new_idx;
  assign arm_take  = arm.arm && (arm_ahead < ARM_AHEAD_LATE);

endmodule
