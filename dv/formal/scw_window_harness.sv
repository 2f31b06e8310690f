// ============================================================================
// scw_window_harness.sv : window units and aligner rules for proofs
// ============================================================================

module scw_window_harness
  import scw_pkg::*;
(
    input logic clk,
    input logic rst,

    // Register settings
    input logic        [         1:0][      2:0] rows,
    input logic        [         1:0][MEM_W-1:0] memory,
    input lane_table_t [         1:0]            lanes,
    input logic        [         1:0]            slot_valid,
    input logic        [  ITER_W-1:0]            iters,
    input logic        [OFFSET_W-1:0]            offset,
    input logic                                  early_stop,

    // Aligned words
    input logic                       rx_valid,
    input llr_word_t                  rx_llr,
    input logic      [WORD_IDX_W-1:0] rx_word_idx,
    input logic                       rx_aw_hit,
    input logic                       rx_aw_polarity,
    input logic                       rx_lock_start,

    // Voted arm
    input logic                   arm_arm,
    input logic                   arm_slot,
    input logic [FRAME_IDX_W-1:0] arm_frame_idx,

    // Processor write-back side
    input logic        [N_PROC-1:0]               wb_valid_in,
    input logic        [N_PROC-1:0][ PHASE_W-1:0] wb_phase_in,
    input delta_word_t [N_PROC-1:0][NUM_MATS-1:0] wb_delta_in,
    input logic        [N_PROC-1:0]               sat_in,

    // Unit outputs
    scw_rxctl_if rxctl,
    scw_entry_if entry,
    scw_exit_if  exitp,

    output logic                       rd_valid[N_PROC],
    output logic        [ PHASE_W-1:0] rd_phase[N_PROC],
    output post_word_t  [NUM_MATS-1:0] rd_post [N_PROC],
    output rb_desc_t                   rd_desc [N_PROC],

    // Check window and row block records
    output logic                checking,
    output logic                loss,
    output logic [PHASE_W-1:0]  phase_q,
    output logic                slot_end,
    output pos_tag_t            window_tag [N_STAGES],
    output rb_desc_t            window_desc[N_STAGES]
);

  localparam int WINDOW = N_STAGES;
  localparam int LAST_PHASE = NUM_PHASES - 1;

  // ==========================================================================
  // Units
  // ==========================================================================
  scw_cfg_if cfg ();
  scw_rxword_if rx ();
  scw_arm_if arm ();
  scw_event_if ev ();

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cfg.prof[s].memory    = memory[s];
      cfg.prof[s].rows      = rows[s];
      cfg.prof[s].num_edges = '0;
      cfg.prof[s].lanes     = lanes[s];
    end
  end

  assign cfg.slot_valid      = slot_valid;
  assign cfg.iters           = iters;
  assign cfg.offset          = offset;
  assign cfg.early_stop      = early_stop;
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

  assign rxctl.lock          = 1'b0;
  assign rxctl.uncorrectable = 1'b0;
  assign rxctl.lock_loss     = 1'b0;

  scw_wctl u_wctl (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg),
      .rx   (rx),
      .arm  (arm),
      .rxctl(rxctl),
      .ev   (ev),
      .entry(entry)
  );

  logic                       wb_valid[N_PROC];
  logic        [ PHASE_W-1:0] wb_phase[N_PROC];
  delta_word_t [NUM_MATS-1:0] wb_delta[N_PROC];
  logic                       sat     [N_PROC];

  for (genvar i = 0; i < N_PROC; i++) begin : g_proc
    assign wb_valid[i] = wb_valid_in[i];
    assign wb_phase[i] = wb_phase_in[i];
    assign wb_delta[i] = wb_delta_in[i];
    assign sat[i]      = sat_in[i];
  end

  scw_wmem u_wmem (
      .clk     (clk),
      .rst     (rst),
      .entry   (entry),
      .rd_valid(rd_valid),
      .rd_phase(rd_phase),
      .rd_post (rd_post),
      .rd_desc (rd_desc),
      .wb_valid(wb_valid),
      .wb_phase(wb_phase),
      .wb_delta(wb_delta),
      .sat     (sat),
      .exitp   (exitp),
      .ev_exit (ev)
  );

  // ==========================================================================
  // Reset and check window
  // ==========================================================================
  logic init_q = 1'b1;
  logic rst_q;
  logic rx_valid_q;

  always @(posedge clk) begin
    init_q     <= 1'b0;
    rst_q      <= rst;
    rx_valid_q <= rst ? 1'b0 : rx_valid;
  end

  // The aligner stops delivering only on loss of lock or in RX reset
  assign loss     = rx_valid_q && !rx_valid;
  // The timer phase is known from the second cycle after reset
  assign checking = !init_q && !rst && !rst_q;

  // ==========================================================================
  // Aligner delivery
  // ==========================================================================
  logic [WORD_IDX_W-1:0] word_idx_q;
  logic                  aw_hit_q;
  logic                  aw_polarity_q;
  logic [WORD_IDX_W-1:0] word_idx_next;

  always @(posedge clk) begin
    word_idx_q    <= rx_word_idx;
    aw_hit_q      <= rx_aw_hit;
    aw_polarity_q <= rx_aw_polarity;
  end

  assign word_idx_next = (int'(word_idx_q) == WORDS_PER_FRAME - 1) ? '0 : word_idx_q + 1'b1;

  always_comb begin
    if (init_q) assume (rst);
    if (rst) assume (!rx_valid);
    if (rx_valid) assume (int'(rx_word_idx) < WORDS_PER_FRAME);
    if (rx_valid && !rx_valid_q) assume (rx_word_idx == '0 && rx_lock_start);
    if (rx_valid && rx_valid_q) assume (rx_word_idx == word_idx_next && !rx_lock_start);
    if (rx_valid && rx_valid_q && rx_word_idx != '0)
      assume (rx_aw_hit == aw_hit_q && rx_aw_polarity == aw_polarity_q);
  end

  // A load validates only a memory of 2 or 3
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (slot_valid[s])
        assume (memory[s] == MEM_W'(MIN_MEMORY) || memory[s] == MEM_W'(MAX_MEMORY));
    end
  end

  // ==========================================================================
  // Row block records
  // ==========================================================================
  // The record sampled in the last phase of slot p is held in entry b of the
  // window during slot p + b + 1, so the last entry is the position that
  // leaves in slot p + WINDOW.
  typedef struct packed {
    pos_tag_t tag;
    rb_desc_t desc;
  } record_t;

  record_t window_q[WINDOW];

  always @(posedge clk) phase_q <= entry.phase_lead;

  assign slot_end = phase_q == PHASE_W'(LAST_PHASE);

  // Processor i sets the two record flags as the record moves from entry
  // 3i + 2 to entry 3i + 3, which processor i + 1 reads.
  function automatic rb_desc_t after_proc(rb_desc_t desc, logic sat, int proc);
    logic read;
    logic found;
    read                = desc.valid && !desc.skip && !desc.stop && (proc < int'(desc.iters));
    found               = read && sat;
    after_proc          = desc;
    after_proc.prev_sat = found;
    after_proc.stop     = desc.stop || (found && desc.early_stop && desc.prev_sat);
  endfunction

  record_t window_next[WINDOW];

  always_comb begin
    window_next[0] = '{tag: entry.tag, desc: entry.desc};
    for (int b = 1; b < WINDOW; b++) window_next[b] = window_q[b-1];
    for (int i = 0; i < N_PROC; i++) begin
      window_next[3*i+3].desc = after_proc(window_q[3*i+2].desc, sat_in[i], i);
    end
  end

  always @(posedge clk) begin
    if (rst || loss) begin
      for (int b = 0; b < WINDOW; b++) window_q[b] <= '0;
    end else if (slot_end) begin
      for (int b = 0; b < WINDOW; b++) window_q[b] <= window_next[b];
    end
  end

  for (genvar b = 0; b < WINDOW; b++) begin : g_window
    assign window_tag[b]  = window_q[b].tag;
    assign window_desc[b] = window_q[b].desc;
  end

endmodule
