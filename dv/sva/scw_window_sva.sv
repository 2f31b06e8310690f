// ============================================================================
// scw_window_sva.sv : window entry, exit and slot-use assertions
// ============================================================================

module scw_window_sva
  import scw_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   rx_valid,
    input logic     [        1:0] slot_valid,
    input logic     [  MEM_W-1:0] memory     [2],
    input logic                   armed,
    input logic     [PHASE_W-1:0] phase_lead,
    input pos_tag_t               entry_tag,
    input rb_desc_t               entry_desc,
    input logic                   exit_valid,
    input logic     [PHASE_W-1:0] exit_phase,
    input pos_tag_t               exit_tag,
    input rb_desc_t               exit_desc,
    input logic     [        1:0] claim,
    input logic     [        1:0] in_use
);

  localparam int WINDOW = N_STAGES;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(NUM_PHASES - 1);
  localparam int RELEASE_CYCLES = 5 * NUM_PHASES;
  localparam int RELEASE_W = $clog2(RELEASE_CYCLES + 1);

  typedef struct packed {
    pos_tag_t tag;
    rb_desc_t desc;
  } record_t;

  // Fields of the last entered tag that the entry checks compare
  typedef struct packed {
    logic                   valid;
    logic                   slot;
    logic                   term;
    logic [MEM_W-1:0]       memory;
    logic [FRAME_IDX_W-1:0] frame_idx;
    logic [POS_W-1:0]       pos;
  } last_tag_t;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Check window
  // ==========================================================================
  // The timer phase is known from the second cycle after a reset, before
  // which the state may be random. The check waits on a sampled flag,
  // because disable iff sees the reset register after its update.
  bit   reset_seen;
  logic rst_q;
  logic ready;
  logic rx_valid_q;
  logic [1:0] claim_q;
  logic loss;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    rst_q      <= rst;
    rx_valid_q <= rst ? 1'b0 : rx_valid;
    claim_q    <= rst ? 2'b00 : claim;
  end

  assign loss  = rx_valid_q && !rx_valid;
  assign ready = !rst_q;

  default disable iff (rst || !reset_seen);

  // ==========================================================================
  // Window schedule
  // ==========================================================================
  logic    [PHASE_W-1:0] phase;
  logic                  slot_end;
  record_t               entering;
  record_t               window_q [WINDOW];
  record_t               leaving;
  last_tag_t             last_q;
  logic    [        1:0] held;
  logic    [        1:0] held_q;
  logic                  chain_q;
  logic    [  MEM_W-1:0] claim_mem_q;
  logic                  same_frame;
  logic                  chain_frame;
  logic    [RELEASE_W-1:0] release_q[2];

  always @(posedge clk) phase <= phase_lead;

  assign slot_end = phase == LAST_PHASE;
  assign entering = '{tag: entry_tag, desc: entry_desc};
  assign leaving  = window_q[WINDOW-1];

  always @(posedge clk) begin
    if (rst || loss) begin
      for (int b = 0; b < WINDOW; b++) window_q[b] <= '0;
      last_q <= '0;
    end else if (slot_end) begin
      window_q[0] <= entering;
      for (int b = 1; b < WINDOW; b++) window_q[b] <= window_q[b-1];
      last_q <= '{
          valid: entry_tag.valid,
          slot: entry_tag.slot,
          term: entry_tag.term,
          memory: entry_tag.memory,
          frame_idx: entry_tag.frame_idx,
          pos: entry_tag.pos
      };
    end
  end

  always_comb begin
    held = claim_q;
    if (entry_tag.valid) held[entry_tag.slot] = 1'b1;
    for (int b = 0; b < WINDOW; b++) begin
      if (window_q[b].tag.valid) held[window_q[b].tag.slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    held_q <= rst ? 2'b00 : held;
    if (claim[1]) claim_mem_q <= memory[1];
    else if (claim[0]) claim_mem_q <= memory[0];
    if (rst || loss) chain_q <= 1'b0;
    else if (slot_end && entry_tag.valid && entry_tag.pos == '0) chain_q <= entry_tag.chain_start;
  end

  assign same_frame  = entry_tag.valid && last_q.valid && entry_tag.pos != '0;
  assign chain_frame = (entry_tag.pos == '0) ? entry_tag.chain_start : chain_q;

  // Cycles left of the hold after the last exit word of a slot
  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rst) release_q[s] <= '0;
      else if (exit_valid && exit_phase == LAST_PHASE && int'(exit_tag.slot) == s)
        release_q[s] <= RELEASE_W'(RELEASE_CYCLES);
      else if (release_q[s] != '0) release_q[s] <= release_q[s] - 1'b1;
    end
  end

  logic follows;

  assign follows = (int'(last_q.pos) == POS_PER_FRAME - 1)
      ? entry_tag.pos == '0 && entry_tag.frame_idx == last_q.frame_idx + 1'b1
      : entry_tag.pos == last_q.pos + 1'b1 && entry_tag.frame_idx == last_q.frame_idx;

  // ==========================================================================
  // Exit
  // ==========================================================================
  a_exit_phase :
  assert property (ready |-> exit_phase == phase);
  a_exit_valid :
  assert property (ready |-> exit_valid == leaving.tag.valid);
  // The processors set the two record flags on the way, so only the fields
  // made at entry are compared.
  rb_desc_t exit_entry_fields;

  always_comb begin
    exit_entry_fields          = exit_desc;
    exit_entry_fields.prev_sat = leaving.desc.prev_sat;
    exit_entry_fields.stop     = leaving.desc.stop;
  end

  a_exit_record :
  assert property (ready && leaving.tag.valid
                   |-> exit_tag == leaving.tag && exit_entry_fields == leaving.desc);

  // ==========================================================================
  // Entry
  // ==========================================================================
  a_entry_held :
  assert property (ready && phase != PHASE_W'(1) && !$past(loss)
                   && (entry_tag.valid || $past(entry_tag.valid)) |-> $stable(entry_tag));
  a_entry_desc :
  assert property (ready |-> entry_desc.valid == entry_tag.valid
                   && (!entry_tag.valid || entry_desc.slot == entry_tag.slot));
  a_entry_pos :
  assert property (ready && entry_tag.valid |-> int'(entry_tag.pos) < POS_PER_FRAME);
  a_entry_memory :
  assert property (ready && entry_tag.valid |-> entry_tag.memory == MEM_W'(MIN_MEMORY)
                   || entry_tag.memory == MEM_W'(MAX_MEMORY));
  a_entry_claim_memory :
  assert property (ready && phase == PHASE_W'(1) && entry_tag.valid && entry_tag.pos == '0
                   && !$past(loss) |-> entry_tag.memory == claim_mem_q);
  a_entry_term :
  assert property (ready && entry_tag.valid && entry_tag.term
                   |-> int'(entry_tag.pos) >= POS_PER_FRAME - int'(entry_tag.memory));
  a_entry_last :
  assert property (ready && entry_tag.valid |-> entry_tag.last_frame == entry_tag.term);
  a_entry_skip :
  assert property (ready && entry_desc.valid |-> entry_desc.skip == (!entry_tag.deliver
                   && int'(entry_tag.pos) < int'(entry_tag.memory)));
  a_entry_frame_memory :
  assert property (ready && slot_end && same_frame |-> entry_tag.memory == last_q.memory);
  a_entry_term_span :
  assert property (ready && slot_end && same_frame
                   && int'(entry_tag.pos) > POS_PER_FRAME - int'(entry_tag.memory)
                   |-> entry_tag.term == last_q.term);
  a_entry_masks :
  assert property (ready && slot_end && entry_desc.valid && (entry_tag.pos == '0 || same_frame)
                   |-> entry_desc.mask_b1 == (chain_frame && int'(entry_tag.pos) < 1)
                   && entry_desc.mask_b2 == (chain_frame && int'(entry_tag.pos) < 2)
                   && entry_desc.mask_b3 == (chain_frame && int'(entry_tag.pos) < 3));
  a_entry_order :
  assert property (ready && slot_end && entry_tag.valid && last_q.valid
                   |-> follows);
  a_entry_frame_slot :
  assert property (ready && slot_end && entry_tag.valid && last_q.valid && entry_tag.pos != '0
                   |-> entry_tag.slot == last_q.slot);

  // ==========================================================================
  // Slot ownership
  // ==========================================================================
  a_claim_single :
  assert property (ready |-> claim != 2'b11);
  a_claim_valid :
  assert property (ready |-> (claim & ~slot_valid) == 2'b00);
  a_claim_record :
  assert property (ready && claim != 2'b00 |=> entry_tag.valid && entry_tag.pos == '0
                   && claim_q[entry_tag.slot]);
  a_record_claimed :
  assert property (ready && phase == PHASE_W'(1) && entry_tag.valid && entry_tag.pos == '0
                   && !$past(loss) |-> claim_q[entry_tag.slot]);
  a_slot_held :
  assert property (ready |-> (held & ~in_use) == 2'b00);
  for (genvar s = 0; s < 2; s++) begin : g_release
    a_release_hold :
    assert property (ready && release_q[s] != '0 |-> in_use[s]);
    a_release_free :
    assert property (ready && in_use[s] |-> held[s] || held_q[s] || release_q[s] != '0 || armed);
  end

endmodule

bind scw_dec scw_window_sva u_window_sva (
    .clk       (clk),
    .rst       (rst),
    .rx_valid  (rx.valid),
    .slot_valid(cfg.slot_valid),
    .memory    ('{cfg.prof[0].memory, cfg.prof[1].memory}),
    .armed     (rxctl.armed),
    .phase_lead(entry.phase_lead),
    .entry_tag (entry.tag),
    .entry_desc(entry.desc),
    .exit_valid(exitp.valid),
    .exit_phase(exitp.phase),
    .exit_tag  (exitp.tag),
    .exit_desc (exitp.desc),
    .claim     (rxctl.claim),
    .in_use    (rxctl.in_use)
);
