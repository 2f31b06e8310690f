// ============================================================================
// scw_txfrm_build.sv : frame starts, chain state and switch countdown
// ============================================================================

module scw_txfrm_build
  import scw_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,
           scw_cfg_if.unit                   cfg,
           scw_txctl_if.tx                   ctl,
    input  logic                             accept,
    output logic                             frame_start,
    output logic                             desc_slot,
    output logic                             desc_short,
    output logic                             desc_last,
    output logic           [      MEM_W-1:0] desc_memory,
    output logic                             desc_chain_start,
    output logic                             desc_ann_valid,
    output logic                             desc_ann_slot,
    output logic           [ OH_COUNT_W-1:0] desc_countdown,
    output logic           [BLOCK_IDX_W-1:0] desc_blocks
);

  localparam int LAST_WORD = WORDS_PER_FRAME - 1;
  localparam int TIMER_W = $clog2(WORDS_PER_FRAME);

  // Block slots of a frame, ordinary and last, for K = 20 and K = 21 and a
  // last frame ending in m termination positions
  function automatic int frame_slots(int k);
    return (POS_PER_FRAME * k * Z - OH_BITS) / CLIENT_W;
  endfunction

  function automatic int last_slots(int k, int m);
    int count = 0;
    int all = frame_slots(k);
    int usable = (POS_PER_FRAME - m) * k * Z - CRC_W;
    while (count < all && OH_BITS + CLIENT_W * (count + 1) <= usable) count++;
    return count;
  endfunction

  localparam int SLOTS_R4 = frame_slots(NUM_COLS - 4);
  localparam int SLOTS_R3 = frame_slots(NUM_COLS - 3);
  localparam int LAST_SLOTS_R4_M2 = last_slots(NUM_COLS - 4, MIN_MEMORY);
  localparam int LAST_SLOTS_R3_M2 = last_slots(NUM_COLS - 3, MIN_MEMORY);
  localparam int LAST_SLOTS_R4_M3 = last_slots(NUM_COLS - 4, MAX_MEMORY);
  localparam int LAST_SLOTS_R3_M3 = last_slots(NUM_COLS - 3, MAX_MEMORY);

  // --------------------------------------------------------------------------
  // Chain state
  // --------------------------------------------------------------------------
  logic                  running_q;
  logic                  active_q;
  logic                  pending_q;
  logic                  pending_slot_q;
  logic [OH_COUNT_W-1:0] lead_q;
  logic [OH_COUNT_W-1:0] countdown_q;
  logic [           7:0] chain_frames_q;
  logic [   TIMER_W-1:0] timer;
  logic                  retired_slot_q;
  logic [           5:0] retire_count_q;

  logic                  start_ok;
  logic                  commit;
  logic                  new_chain;
  logic                  active_next;
  logic [OH_COUNT_W-1:0] countdown_next;
  logic [           7:0] chain_frames_next;
  logic                  pending_next;
  logic                  running_next;

  assign start_ok    = !rst && !running_q && cfg.slot_valid[cfg.tx_start_slot];
  assign frame_start = start_ok || (!rst && running_q && timer == TIMER_W'(LAST_WORD));
  assign commit      = frame_start && running_q && countdown_q == OH_COUNT_W'(1);
  assign new_chain   = frame_start && (!running_q || commit);

  always_comb begin
    running_next      = running_q || start_ok;
    active_next       = active_q;
    countdown_next    = countdown_q;
    chain_frames_next = chain_frames_q;
    pending_next      = pending_q;
    if (frame_start) begin
      if (new_chain) begin
        active_next       = running_q ? pending_slot_q : cfg.tx_start_slot;
        countdown_next    = '0;
        chain_frames_next = 8'd1;
        pending_next      = 1'b0;
      end else begin
        if (chain_frames_q != 8'hFF) chain_frames_next = chain_frames_q + 8'd1;
        if (countdown_q != '0) countdown_next = countdown_q - 1'b1;
        else if (pending_q) countdown_next = lead_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      running_q      <= 1'b0;
      active_q       <= 1'b0;
      pending_q      <= 1'b0;
      pending_slot_q <= 1'b0;
      lead_q         <= '0;
      countdown_q    <= '0;
      chain_frames_q <= '0;
      timer          <= '0;
    end else begin
      running_q      <= running_next;
      active_q       <= active_next;
      countdown_q    <= countdown_next;
      chain_frames_q <= chain_frames_next;
      pending_q      <= pending_next || ctl.arm;
      if (ctl.arm) begin
        pending_slot_q <= ctl.arm_slot;
        lead_q         <= ctl.arm_lead;
      end
      timer <= (frame_start || timer == TIMER_W'(LAST_WORD)) ? '0 : timer + 1'b1;
    end
  end

  // The old slot stays in use until the last word of its chain leaves tx_data
  always_ff @(posedge clk) begin
    if (rst) begin
      retired_slot_q <= 1'b0;
      retire_count_q <= '0;
    end else if (commit) begin
      retired_slot_q <= active_q;
      retire_count_q <= 6'(TX_MAP_LEAD);
    end else if (retire_count_q != '0) begin
      retire_count_q <= retire_count_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // State seen by the registers
  // --------------------------------------------------------------------------
  assign ctl.running = running_next && !rst;
  assign ctl.active_slot = active_next;
  assign ctl.pending = pending_next && !rst;
  assign ctl.pending_slot = pending_slot_q;
  assign ctl.countdown = countdown_next;
  assign ctl.chain_frames = chain_frames_next;
  assign ctl.in_use        = rst ? 2'b00 :
      (running_next ? (2'b01 << active_next) : 2'b00) |
      (pending_next ? (2'b01 << pending_slot_q) : 2'b00) |
      (commit ? (2'b01 << active_q) : 2'b00) |
      ((retire_count_q != '0) ? (2'b01 << retired_slot_q) : 2'b00);
  assign ctl.frame_start = frame_start;
  assign ctl.commit = commit;
  assign ctl.start_refused = !rst && !running_q && !cfg.slot_valid[cfg.tx_start_slot];

  // --------------------------------------------------------------------------
  // Blocks of the frame
  // --------------------------------------------------------------------------
  // Only blocks taken before the frame start count, so the handshake of the
  // same cycle joins the count after the frame is built.
  logic [      6:0] unframed;
  logic             short_rows;
  logic [MEM_W-1:0] memory;
  logic             last_next;
  logic [      5:0] slots;
  logic [      6:0] blocks;

  assign short_rows = cfg.prof[active_next].rows == 3'd3;
  assign memory     = cfg.prof[active_next].memory;
  assign last_next  = countdown_next == OH_COUNT_W'(1);

  always_comb begin
    if (!last_next) slots = 6'(short_rows ? SLOTS_R3 : SLOTS_R4);
    else if (memory == MEM_W'(MAX_MEMORY))
      slots = 6'(short_rows ? LAST_SLOTS_R3_M3 : LAST_SLOTS_R4_M3);
    else slots = 6'(short_rows ? LAST_SLOTS_R3_M2 : LAST_SLOTS_R4_M2);
    blocks = (unframed < 7'(slots)) ? unframed : 7'(slots);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      unframed <= '0;
    end else begin
      unframed <= unframed + 7'(accept) - (frame_start ? blocks : 7'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Frame descriptor
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (frame_start) begin
      desc_slot        <= active_next;
      desc_short       <= short_rows;
      desc_last        <= last_next;
      desc_memory      <= memory;
      desc_chain_start <= new_chain;
      desc_ann_valid   <= countdown_next != '0;
      desc_ann_slot    <= (countdown_next != '0) && pending_slot_q;
      desc_countdown   <= countdown_next;
      desc_blocks      <= BLOCK_IDX_W'(blocks);
    end
  end

endmodule
