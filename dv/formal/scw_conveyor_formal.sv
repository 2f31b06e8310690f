// ============================================================================
// scw_conveyor_formal.sv : conveyor reads, write-back taps and rule 5
// ============================================================================

module scw_conveyor_formal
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

    // Start of the watched word
    input logic watch
);

  localparam int WINDOW = N_STAGES;
  localparam int STAGE_CELLS = NUM_PHASES;
  localparam int EXIT_CELL = 3 * STAGE_CELLS * N_PROC + 22;
  localparam int EXIT_AGE = EXIT_CELL + 1;
  localparam int AGE_W = $clog2(EXIT_AGE + 1);
  localparam int SUM_W = POST_W + 2;
  localparam int DELTA_LIMIT = 120;

  typedef struct packed {
    pos_tag_t tag;
    rb_desc_t desc;
  } record_t;

  typedef logic signed [SUM_W-1:0] sum_t;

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

  // ==========================================================================
  // Write-back contract
  // ==========================================================================
  logic [PHASE_W-1:0] wb_phase_expected;

  assign wb_phase_expected = (phase_q >= PHASE_W'(WB_LAG)) ? phase_q - PHASE_W'(WB_LAG)
                                                            : phase_q + PHASE_W'(NUM_PHASES - WB_LAG);

  always_comb begin
    for (int i = 0; i < N_PROC; i++) begin
      if (wb_valid_in[i]) begin
        assume (wb_phase_in[i] == wb_phase_expected);
        for (int m = 0; m < NUM_MATS; m++) begin
          for (int b = 0; b < WORD_BITS; b++) begin
            assume (wb_delta_in[i][m][b] >= -DELTA_LIMIT && wb_delta_in[i][m][b] <= DELTA_LIMIT);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Row block records
  // ==========================================================================
  record_t entering;

  assign entering = '{tag: entry.tag, desc: entry.desc};

`ifdef CONVEYOR_DATA
  // Processor i updates row block u - 3i - 1 in slot u, whose record is in
  // entry 3i of the window
  for (genvar i = 0; i < N_PROC; i++) begin : g_desc
    always @(posedge clk) begin
      if (checking) begin
        read_desc :
        assert (rd_desc[i].valid == window_desc[3*i].valid
                && (!rd_desc[i].valid || rd_desc[i] == window_desc[3*i]));
      end
    end
  end

  // ==========================================================================
  // Processor reads
  // ==========================================================================
  for (genvar i = 0; i < N_PROC; i++) begin : g_read
    always @(posedge clk) begin
      if (checking) begin
        read_phase : assert (rd_phase[i] == phase_q);
      end
    end

    // B3 of processor i and B0 of processor i+1 read one cell
    if (i + 1 < N_PROC) begin : g_shared
      always @(posedge clk) begin
        if (checking) begin
          read_shared : assert (rd_post[i][NUM_MATS-1] == rd_post[i+1][0]);
        end
      end
    end
  end

  // ==========================================================================
  // Watched word
  // ==========================================================================
  // One word is followed from cell 0 (entry.word) to the exit. It is in cell
  // age_q in every later cycle of its transit, and value_q holds the
  // posteriors that the schedule gives it there.
  logic                   watch_q;
  logic       [AGE_W-1:0] age_q;
  post_word_t             value_q;
  post_word_t             value_next;
  logic                   tap_front;
  logic       [      1:0] tap_count;
  logic                   cancel;

  function automatic logic at_read(logic [AGE_W-1:0] age, int i, int m);
    return int'(age) == 3 * STAGE_CELLS * i + STAGE_CELLS * m + STAGE_CELLS - 1;
  endfunction

  // The tap in front of cell 18i + 6m + 22 adds to the word in the cell before
  function automatic logic at_tap(logic [AGE_W-1:0] age, int i, int m);
    return int'(age) == 3 * STAGE_CELLS * i + STAGE_CELLS * m + 3 * STAGE_CELLS + 3;
  endfunction

  function automatic post_t limit(sum_t value);
    if (value > sum_t'(POST_MAX)) return post_t'(POST_MAX);
    if (value < -sum_t'(POST_MAX)) return post_t'(-POST_MAX);
    return post_t'(value);
  endfunction

  // Sum of every valid write-back at the watched word, limited once
  always_comb begin
    tap_front = 1'b0;
    tap_count = '0;
    for (int i = 0; i < N_PROC; i++) begin
      for (int m = 0; m < NUM_MATS; m++) begin
        if (at_tap(age_q, i, m)) begin
          tap_front = 1'b1;
          if (wb_valid_in[i]) tap_count = tap_count + 1'b1;
        end
      end
    end
    for (int b = 0; b < WORD_BITS; b++) begin
      sum_t sum;
      sum = sum_t'(value_q[b]);
      for (int i = 0; i < N_PROC; i++) begin
        for (int m = 0; m < NUM_MATS; m++) begin
          if (at_tap(age_q, i, m) && wb_valid_in[i]) sum = sum + sum_t'(wb_delta_in[i][m][b]);
        end
      end
      value_next[b] = limit(sum);
    end
  end

  // Hard decision and zero flag of the watched word
  logic [WORD_BITS-1:0] hard_expected;
  logic [WORD_BITS-1:0] zero_expected;

  always_comb begin
    for (int b = 0; b < WORD_BITS; b++) begin
      hard_expected[b] = value_q[b][POST_W-1];
      zero_expected[b] = value_q[b] == '0;
    end
  end

  // Words on the conveyor at a flush are undefined
  assign cancel = rst || loss || entry.flush;

  always @(posedge clk) begin
    if (cancel || (watch_q && int'(age_q) == EXIT_AGE)) begin
      watch_q <= 1'b0;
    end else if (!watch_q && watch && checking) begin
      watch_q <= 1'b1;
      age_q   <= AGE_W'(1);
      value_q <= entry.word;
    end else if (watch_q) begin
      age_q   <= age_q + 1'b1;
      value_q <= value_next;
    end
  end

  for (genvar i = 0; i < N_PROC; i++) begin : g_stage
    for (genvar m = 0; m < NUM_MATS; m++) begin : g_mat
      always @(posedge clk) begin
        if (checking && watch_q && at_read(age_q, i, m)) begin
          read_stage : assert (rd_post[i][m] == value_q);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (checking && watch_q && int'(age_q) == EXIT_AGE) begin
      exit_hard : assert (exitp.hard == hard_expected);
      exit_zero : assert (exitp.zero == zero_expected);
    end
  end

  // ==========================================================================
  // Reachability of the data checks
  // ==========================================================================
  post_word_t value_twice;

  // The same write-backs limited after each one in turn
  always_comb begin
    for (int b = 0; b < WORD_BITS; b++) begin
      post_t first;
      first = value_q[b];
      for (int i = 0; i < N_PROC; i++) begin
        for (int m = 0; m < NUM_MATS; m++) begin
          if (at_tap(age_q, i, m) && wb_valid_in[i])
            first = limit(sum_t'(first) + sum_t'(wb_delta_in[i][m][b]));
        end
      end
      value_twice[b] = first;
    end
  end

  always @(posedge clk) begin
    if (checking) begin
      shared_read_valid :
      cover (watch_q && at_read(age_q, 0, NUM_MATS - 1) && rd_desc[0].valid && rd_desc[1].valid);
      tap_two_deltas : cover (watch_q && tap_front && tap_count == 2'd2);
      tap_limit_once : cover (watch_q && tap_count == 2'd2 && value_twice != value_next);
      watched_exit : cover (watch_q && int'(age_q) == EXIT_AGE);
    end
  end
`endif

`ifdef CONVEYOR_RULE5
  // ==========================================================================
  // Rule 5 against the slot of the next frame
  // ==========================================================================
  // last_q holds position 11 of frame F as position 0 of F+1 enters. The
  // aligner then delivers word 23 of F+1, which carries its AW result.
  record_t last_q;
  logic    arm_seen_q;
  logic    next_frame;

  always @(posedge clk) begin
    if (rst || loss) last_q <= '0;
    else if (slot_end) last_q <= entering;
  end

  // Any arm since position 0 of F entered
  always @(posedge clk) begin
    if (rst) arm_seen_q <= 1'b1;
    else if (slot_end && entering.tag.valid && entering.tag.pos == '0)
      arm_seen_q <= arm_arm || rxctl.armed;
    else if (arm_arm || rxctl.armed) arm_seen_q <= 1'b1;
  end

  // Words delivered without a gap since word 0 of position 9 of F, which a
  // valid position 11 in last_q implies because delivery starts at word 0 of
  // a frame. The count lets the induction see the rule 5 decision.
  localparam int RUN_WORDS = ENTRY_DELAY + 4 * NUM_PHASES;

  logic [$clog2(RUN_WORDS+1)-1:0] run_q;

  always @(posedge clk) begin
    if (rst || !rx_valid) run_q <= '0;
    else if (int'(run_q) < RUN_WORDS) run_q <= run_q + 1'b1;
  end

  assign next_frame = checking && slot_end && rx_valid && int'(run_q) == RUN_WORDS
                      && last_q.tag.valid && int'(last_q.tag.pos) == POS_PER_FRAME - 1;

  function automatic logic follows(pos_tag_t prev, pos_tag_t next);
    if (int'(prev.pos) == POS_PER_FRAME - 1)
      return next.pos == '0 && next.frame_idx == prev.frame_idx + 1'b1;
    return next.pos == prev.pos + 1'b1 && next.frame_idx == prev.frame_idx;
  endfunction

  // Frame properties of the window proof, repeated here for the induction
  always @(posedge clk) begin
    if (checking && slot_end && entering.tag.valid) begin
      frame_memory :
      assert (entering.tag.memory == MEM_W'(MIN_MEMORY) || entering.tag.memory == MEM_W'(MAX_MEMORY));
      frame_term :
      assert (!entering.tag.term
              || int'(entering.tag.pos) >= POS_PER_FRAME - int'(entering.tag.memory));
    end
    if (checking && slot_end && entering.tag.valid && last_q.tag.valid) begin
      frame_order : assert (follows(last_q.tag, entering.tag));
      frame_slot : assert (entering.tag.pos == '0 || entering.tag.slot == last_q.tag.slot);
      frame_same_memory :
      assert (entering.tag.pos == '0 || entering.tag.memory == last_q.tag.memory);
    end
    if (checking && slot_end && entering.tag.valid && last_q.tag.valid && entering.tag.pos != '0
        && int'(entering.tag.pos) > POS_PER_FRAME - int'(entering.tag.memory)) begin
      frame_term_span : assert (entering.tag.term == last_q.tag.term);
    end
  end

  always @(posedge clk) begin
    if (next_frame && rx_aw_hit) begin
      rule5_hit : assert (last_q.tag.term == (rx_aw_polarity != last_q.tag.slot));
    end
    if (next_frame && !rx_aw_hit && !arm_seen_q && !arm_arm && !rxctl.armed) begin
      rule5_miss : assert (!last_q.tag.term);
    end
  end

  always @(posedge clk) begin
    if (checking) begin
      rule5_switch : cover (next_frame && rx_aw_hit && last_q.tag.term);
      rule5_stay : cover (next_frame && !rx_aw_hit && !arm_seen_q && !arm_arm && !rxctl.armed);
    end
  end
`endif

endmodule
