// ============================================================================
// tb_wmem.sv : window control and conveyor testbench
// ============================================================================

module tb_wmem;
  import scw_pkg::*;
  import tb_wmem_pkg::*;

  localparam int MAX_CYCLES = 9000;
  localparam int MAX_POS = 1200;
  localparam int EXIT_SLOTS = N_STAGES;
  localparam int MARGIN = 5 * NUM_PHASES;
  localparam int SLOT_MEMORY[2] = '{MAX_MEMORY, MIN_MEMORY};
  localparam int RESET_CYCLES = 10;

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================
  logic clk;

  initial clk = 1'b0;
  logic rst;

  always #5 clk = ~clk;

  scw_cfg_if cfg ();
  scw_rxword_if rx ();
  scw_arm_if arm ();
  scw_rxctl_if rxctl ();
  scw_event_if ev ();
  scw_exit_if exitp ();
  scw_entry_if entry ();

  logic                       rd_valid [N_PROC];
  logic        [ PHASE_W-1:0] rd_phase [N_PROC];
  post_word_t  [NUM_MATS-1:0] rd_post  [N_PROC];
  rb_desc_t                   rd_desc  [N_PROC];
  logic                       wb_valid [N_PROC];
  logic        [ PHASE_W-1:0] wb_phase [N_PROC];
  delta_word_t [NUM_MATS-1:0] wb_delta [N_PROC];
  logic                       sat      [N_PROC];
  int                         row_block[N_PROC];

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

  // Window checker of the decoder, bound here because the bench has no
  // scw_dec around the two units
  scw_window_sva u_window_sva (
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

  for (genvar i = 0; i < N_PROC; i++) begin : g_proc
    tb_proc #(
        .PROC_INDEX(i)
    ) u_proc (
        .clk      (clk),
        .rst      (rst),
        .row_block(row_block[i]),
        .rd_valid (rd_valid[i]),
        .rd_phase (rd_phase[i]),
        .rd_post  (rd_post[i]),
        .rd_desc  (rd_desc[i]),
        .wb_valid (wb_valid[i]),
        .wb_phase (wb_phase[i]),
        .wb_delta (wb_delta[i]),
        .sat      (sat[i])
    );
  end

  // ==========================================================================
  // Stimulus schedule, one entry per cycle
  // ==========================================================================
  typedef enum {
    LLR_HASH,
    LLR_MINUS_20,
    LLR_NEGATIVE
  } llr_src_t;

  bit       s_valid     [MAX_CYCLES];
  int       s_word      [MAX_CYCLES];
  bit       s_hit       [MAX_CYCLES];
  bit       s_pol       [MAX_CYCLES];
  bit       s_lock_start[MAX_CYCLES];
  bit       s_arm       [MAX_CYCLES];
  bit       s_arm_slot  [MAX_CYCLES];
  int       s_arm_frame [MAX_CYCLES];
  bit [1:0] s_slot_valid[MAX_CYCLES];
  int       s_iters     [MAX_CYCLES];
  int       s_offset    [MAX_CYCLES];
  bit       s_early_stop[MAX_CYCLES];
  llr_src_t s_llr_src   [MAX_CYCLES];
  int       last_cycle;
  int       build_cycle;
  int       build_frame;

  function automatic void add_idle(int cycles);
    for (int c = 0; c < cycles; c++) begin
      s_valid[build_cycle] = 1'b0;
      build_cycle++;
    end
  endfunction

  function automatic void add_frame(bit hit, bit pol, bit lock_start);
    if (lock_start) build_frame = 0;
    else build_frame = (build_frame + 1) % 16;
    for (int w = 0; w < WORDS_PER_FRAME; w++) begin
      s_valid[build_cycle]      = 1'b1;
      s_word[build_cycle]       = w;
      s_hit[build_cycle]        = hit;
      s_pol[build_cycle]        = pol;
      s_lock_start[build_cycle] = lock_start && (w == 0);
      build_cycle++;
    end
  endfunction

  // Frame whose word gap_word is lost, with the word valid low in its place
  function automatic void add_gap_frame(bit hit, bit pol, int gap_word);
    build_frame = (build_frame + 1) % 16;
    for (int w = 0; w < WORDS_PER_FRAME; w++) begin
      s_valid[build_cycle] = (w != gap_word);
      s_word[build_cycle]  = w;
      s_hit[build_cycle]   = hit;
      s_pol[build_cycle]   = pol;
      build_cycle++;
    end
  endfunction

  function automatic void add_arm(int at, bit slot, int frame);
    s_arm[at]       = 1'b1;
    s_arm_slot[at]  = slot;
    s_arm_frame[at] = frame % 16;
  endfunction

  // Channel LLRs of the words delivered from cycle first to first + count - 1
  function automatic void set_llr_src(int first, int count, llr_src_t src);
    for (int c = first; c < first + count; c++) s_llr_src[c] = src;
  endfunction

  function automatic int llr_at(int c, int b);
    case (s_llr_src[c])
      LLR_MINUS_20: return -20;
      LLR_NEGATIVE: return -1 - int'(mix(c, b, 77, 88) % LLR_MAX);
      default:      return llr_value(c, b);
    endcase
  endfunction

  function automatic void set_slot_valid(int from, bit [1:0] value);
    for (int c = from; c < MAX_CYCLES; c++) s_slot_valid[c] = value;
  endfunction

  // Frame start cycle of the next frame to be added
  function automatic int next_frame_cycle();
    return build_cycle;
  endfunction

  task automatic build_schedule();
    int f;
    for (int c = 0; c < MAX_CYCLES; c++) begin
      s_valid[c]      = 1'b0;
      s_word[c]       = 0;
      s_hit[c]        = 1'b0;
      s_pol[c]        = 1'b0;
      s_lock_start[c] = 1'b0;
      s_arm[c]        = 1'b0;
      s_arm_slot[c]   = 1'b0;
      s_arm_frame[c]  = 0;
      s_slot_valid[c] = 2'b11;
      s_llr_src[c]    = LLR_HASH;
    end

    // Iteration count, offset and early stop change every 23 to 70 cycles.
    // Every third run has the full count, so that row blocks can stop at
    // the last processor.
    begin
      int c;
      int iters;
      int offset;
      bit early_stop;
      c = 0;
      iters = N_PROC;
      offset = 1;
      early_stop = 1'b0;
      while (c < MAX_CYCLES) begin
        int run;
        run = 23 + int'(mix(c, 1, 2, 3) % 48);
        for (int d = 0; d < run && c < MAX_CYCLES; d++) begin
          s_iters[c]      = iters;
          s_offset[c]     = offset;
          s_early_stop[c] = early_stop;
          c++;
        end
        iters      = 1 + int'(mix(c, 4, 5, 6) % N_PROC);
        if (mix(c, 10, 11, 12) % 3 == 0) iters = N_PROC;
        offset     = int'(mix(c, 7, 8, 9) % 4);
        early_stop = mix(c, 13, 14, 15) % 3 != 0;
      end
    end

    build_cycle = 0;
    build_frame = 0;
    add_idle(40);

    // Lock A, priming then slot 0 with a missed AW
    add_frame(1, 0, 1);
    add_frame(1, 0, 0);
    add_frame(0, 0, 0);
    add_frame(1, 0, 0);

    // Unannounced chain start by polarity, frame 4 under slot 1
    add_frame(1, 1, 0);

    // Frame 6 misses its AW and takes slot 0 from an arm
    f = next_frame_cycle();
    add_arm(f + 30, 1'b0, 6);
    add_frame(1, 1, 0);
    add_frame(0, 1, 0);

    // Frame 9 switches to slot 1 by polarity, announced
    add_frame(1, 0, 0);
    f = next_frame_cycle();
    add_arm(f + 3, 1'b1, 9);
    add_frame(1, 0, 0);
    add_frame(1, 1, 0);

    // Frames 11 and 12 under an invalid slot 0, frame 13 primes again
    f = next_frame_cycle();
    add_frame(1, 1, 0);
    add_frame(1, 0, 0);
    set_slot_valid(f + 40, 2'b10);
    f = next_frame_cycle();
    add_frame(1, 0, 0);
    set_slot_valid(f + 50, 2'b11);
    add_frame(1, 0, 0);
    add_frame(1, 0, 0);

    // Frame 15 misses its AW with an arm pending for a later frame
    f = next_frame_cycle();
    add_arm(f + 10, 1'b1, 3);
    add_frame(0, 0, 0);
    add_frame(1, 0, 0);

    // Lock is lost in word 5 of frame 18 with an arm pending
    f = next_frame_cycle();
    add_arm(f + 5, 1'b1, 7);
    add_frame(1, 0, 0);
    for (int w = 0; w < 5; w++) begin
      s_valid[build_cycle] = 1'b1;
      s_word[build_cycle]  = w;
      s_hit[build_cycle]   = 1'b1;
      s_pol[build_cycle]   = 1'b0;
      build_cycle++;
    end

    // Lock B out of phase with the old timer, under slot 1, then an
    // announced switch at frame 4 whose AW misses
    add_idle(170);
    add_frame(1, 1, 1);
    add_frame(1, 1, 0);
    f = next_frame_cycle();
    add_arm(f + 60, 1'b0, 4);
    add_frame(1, 1, 0);
    add_frame(0, 1, 0);
    add_frame(0, 1, 0);
    add_frame(1, 0, 0);
    add_frame(1, 0, 0);

    // After frame 7 enters, arms for frame 7 and for 13 frames past the next
    // are dropped, and one for 12 frames past the next is kept
    f = next_frame_cycle();
    add_frame(1, 0, 0);
    add_arm(f + ENTRY_DELAY + 2, 1'b1, build_frame);
    add_arm(f + ENTRY_DELAY + 4, 1'b1, build_frame + 14);
    add_arm(f + ENTRY_DELAY + 6, 1'b1, build_frame + 13);

    // Slot 0 is invalid for one cycle just before the claim of frame 8 and
    // in the claim cycle of frame 9
    f = next_frame_cycle();
    s_slot_valid[f+ENTRY_DELAY-1] = 2'b10;
    add_frame(1, 0, 0);
    f = next_frame_cycle();
    s_slot_valid[f+ENTRY_DELAY] = 2'b10;
    add_frame(1, 0, 0);

    // A one-word drop in frame 11 flushes the window with the lock kept. The
    // words resume in phase without a lock start, so frame 12 primes.
    add_frame(1, 0, 0);
    add_gap_frame(1, 0, 6 * NUM_PHASES - 1);

    // One-word drops whose flush falls in each phase of the entering slot,
    // the first as word 0 of position 10 leaves the entry delay and the last
    // as word 0 of the frame does, in the cycle of its claim. Each is
    // followed by a priming frame and by frames whose positions leave.
    add_frame(1, 0, 0);
    add_frame(1, 0, 0);
    for (int k = 0; k <= NUM_PHASES; k++) begin
      int gap_word;
      if (k == 0) gap_word = 0;
      else if (k == NUM_PHASES) gap_word = ENTRY_DELAY;
      else gap_word = ENTRY_DELAY + (2 * k - 1) * NUM_PHASES + k;
      add_gap_frame(1, 0, gap_word);
      for (int extra = 0; extra < 4; extra++) add_frame(1, 0, 0);
    end

    // Switches by polarity whose termination positions are received as -20
    // and as other negative LLRs, from memory 3 to 2 and back
    f = next_frame_cycle();
    add_frame(1, 0, 0);
    set_llr_src(f + (POS_PER_FRAME - MAX_MEMORY) * NUM_PHASES, MAX_MEMORY * NUM_PHASES,
                LLR_MINUS_20);
    f = next_frame_cycle();
    add_frame(1, 1, 0);
    set_llr_src(f + (POS_PER_FRAME - MAX_MEMORY) * NUM_PHASES, MAX_MEMORY * NUM_PHASES,
                LLR_NEGATIVE);

    // Keep the lock while the last checked positions leave
    for (int extra = 0; extra < (EXIT_SLOTS + POS_PER_FRAME - 1) / POS_PER_FRAME + 1; extra++) begin
      add_frame(1, 0, 0);
    end
    last_cycle = build_cycle;
    if (last_cycle + 2 >= MAX_CYCLES) $fatal(1, "schedule of %0d cycles is too long", last_cycle);
  endtask

  // ==========================================================================
  // Reference state
  // ==========================================================================
  typedef struct {
    bit valid;
    bit slot;
    int frame;
  } tb_arm_t;

  int             errors;
  int             checks;
  int             cycle;
  bit             in_epoch;
  int             epoch_base;
  int             top_pos;
  bit             pos_dead           [MAX_POS];
  int             pos_exit           [MAX_POS];
  int             pos_entry          [MAX_POS];
  pos_tag_t       exp_tag            [MAX_POS];
  rb_desc_t       exp_desc           [MAX_POS];
  byte            ref_post           [MAX_POS] [NUM_PHASES][WORD_BITS];
  bit             ref_chan           [MAX_POS] [NUM_PHASES][WORD_BITS];

  tb_arm_t        arm_ref;
  int             fr_idx;
  bit             fr_slot;
  bit             fr_valid;
  bit             fr_priming;
  bit             fr_chain;
  bit             fr_term;
  int             fr_mem;
  bit             fr_flushed;
  bit             run_ref;
  bit             rx_slot_ref;

  int             cnt_invalid;
  int             cnt_switch;
  int             cnt_unannounced;
  int             dut_invalid;
  int             dut_switch;
  int             dut_unannounced;
  int             dut_rx_unannounced;
  int             cnt_frames_valid;
  int             cnt_priming;
  int             cnt_term;
  int             cnt_exit_words;
  int             cnt_updates;
  int             cnt_saturated;
  int             cnt_late_arms;
  int             cnt_resumed;
  int             cnt_flush_phase    [NUM_PHASES];
  int             cnt_term_negative;
  int             cnt_term_mem     [MAX_MEMORY+1];
  int             cnt_mem_switch;
  int             cnt_shared_reads;
  int             cnt_pair_high;
  int             cnt_pair_low;
  int             cnt_pair_order;

  int             cnt_stop_at        [N_PROC];
  int             cnt_pairs_no_stop;
  int             cnt_unread_sat;
  int             cnt_masked_bin;
  int             cnt_update_total;

  int             pos_corr;
  int             exp_corr           [      $];
  int             exp_hist           [      $];
  int             exp_updates        [      $];
  bit       [1:0] busy_hist          [      4];

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic bit flush_at(int c);
    if (c < 1) return 1'b0;
    return s_valid[c-1] && !s_valid[c];
  endfunction

  // A word delivered at c-12 enters valid unless a flush came in between
  function automatic bit enters_valid(int c);
    if (c < ENTRY_DELAY) return 1'b0;
    if (!s_valid[c-ENTRY_DELAY]) return 1'b0;
    for (int d = c - ENTRY_DELAY + 1; d <= c; d++) begin
      if (flush_at(d)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Position of the current epoch, entered and not flushed
  function automatic bit tracked(int p);
    if (!in_epoch || p < 0 || p > top_pos) return 1'b0;
    return !pos_dead[p];
  endfunction

  // Record of row block r as processor procs sees it, from the stop rule
  typedef struct {
    rb_desc_t desc;
    int       bin;
    int       updates;
  } tb_record_t;

  function automatic bit reads(rb_desc_t desc, int i);
    return desc.valid && !desc.skip && !desc.stop && (i < int'(desc.iters));
  endfunction

  function automatic bit stops(rb_desc_t desc, int i, int r);
    return reads(desc, i) && sat_value(i, r) && desc.early_stop && desc.prev_sat;
  endfunction

  function automatic tb_record_t record_at(int r, int procs);
    tb_record_t rec;
    rec.desc    = exp_desc[r];
    rec.bin     = N_PROC;
    rec.updates = 0;
    for (int i = 0; i < procs; i++) begin
      bit read;
      bit found;
      bit stop;
      read  = reads(rec.desc, i);
      found = read && sat_value(i, r);
      stop  = stops(rec.desc, i, r);
      if (read && !stop) rec.updates++;
      if (found && rec.bin == N_PROC) rec.bin = i;
      rec.desc.prev_sat = found;
      rec.desc.stop     = rec.desc.stop || stop;
    end
    return rec;
  endfunction

  function automatic bit update_expected(int i, int r);
    tb_record_t rec;
    if (!tracked(r)) return 1'b0;
    rec = record_at(r, i);
    return reads(rec.desc, i) && !stops(rec.desc, i, r);
  endfunction

  function automatic int bin_expected(int r);
    if (!tracked(r)) return N_PROC;
    return record_at(r, N_PROC).bin;
  endfunction

  // Cases that the record rule must have met, counted once per row block
  function automatic void count_record_cases(int r);
    tb_record_t rec;
    bit         pair_seen;
    bit         old_rule_bin;
    rec = record_at(r, N_PROC);
    for (int i = 1; i < N_PROC; i++) begin
      tb_record_t seen;
      seen = record_at(r, i);
      if (stops(seen.desc, i, r)) cnt_stop_at[i]++;
    end
    pair_seen = 1'b0;
    for (int i = 1; i < N_PROC && i < int'(exp_desc[r].iters); i++) begin
      if (sat_value(i - 1, r) && sat_value(i, r)) pair_seen = 1'b1;
    end
    if (pair_seen && !exp_desc[r].early_stop) begin
      cnt_pairs_no_stop++;
      check(!rec.desc.stop, "reference stopped a row block with early stopping off");
    end
    for (int i = int'(exp_desc[r].iters); i < N_PROC; i++) begin
      if (sat_value(i, r)) cnt_unread_sat++;
    end
    old_rule_bin = 1'b0;
    for (int i = 0; i < N_PROC; i++) begin
      if (sat_value(i, r)) begin
        old_rule_bin = i != rec.bin;
        break;
      end
    end
    if (old_rule_bin) cnt_masked_bin++;
    cnt_update_total += rec.updates;
  endfunction

  function automatic bit info_column(bit slot, int word, int a);
    int rows;
    rows = slot ? 3 : 4;
    return (word * GROUP_COLS + a) < (NUM_COLS - rows);
  endfunction

  // ==========================================================================
  // Per-cycle checks and reference, at the end of each cycle
  // ==========================================================================
  int slot_now;
  int phase_now;

  function automatic void check_reads();
    for (int i = 0; i < N_PROC; i++) begin
      int r;
      r = slot_now - 3 * i - 1;
      if (in_epoch) begin
        check(int'(rd_phase[i]) == phase_now, $sformatf("proc %0d rd_phase %0d", i, rd_phase[i]));
      end
      if (tracked(r)) begin
        rb_desc_t expected;
        expected = record_at(r, i).desc;
        check(rd_desc[i] == expected, $sformatf(
              "proc %0d rd_desc of row block %0d: %h, expected %h", i, r, rd_desc[i], expected));
        for (int m = 0; m < NUM_MATS; m++) begin
          int q;
          q = r - m;
          // Words of a flushed position are left undefined in the window
          if (tracked(q)) begin
            bit ok;
            ok = 1'b1;
            for (int b = 0; b < WORD_BITS; b++) begin
              if (rd_post[i][m][b] != ref_post[q][phase_now][b]) ok = 1'b0;
            end
            if (m == NUM_MATS - 1 && i + 1 < N_PROC && tracked(q)) cnt_shared_reads++;
            check(ok, $sformatf(
                  "proc %0d read of position %0d word %0d via B%0d: %0d %0d %0d, expected %0d %0d %0d",
                  i,
                  q,
                  phase_now,
                  m,
                  rd_post[i][m][0],
                  rd_post[i][m][1],
                  rd_post[i][m][2],
                  ref_post[q][phase_now][0],
                  ref_post[q][phase_now][1],
                  ref_post[q][phase_now][2]
                  ));
          end
        end
      end else begin
        check(!rd_desc[i].valid, $sformatf("proc %0d rd_desc valid outside the epoch", i));
      end
    end
  endfunction

  // Write-backs of one slot, summed per posterior and limited once. Only
  // processor i's B3 and processor i+1's B0 reach the same position.
  function automatic void apply_updates(int s);
    int sum  [int][NUM_PHASES][WORD_BITS];
    int count[int];
    for (int i = 0; i < N_PROC; i++) begin
      int r;
      r = s - 3 * i - 1;
      if (update_expected(i, r)) begin
        cnt_updates++;
        for (int m = 0; m < NUM_MATS; m++) begin
          int q;
          q = r - m;
          if (q >= 0) begin
            if (!count.exists(q)) begin
              count[q] = 0;
              for (int k = 0; k < NUM_PHASES; k++) begin
                for (int b = 0; b < WORD_BITS; b++) sum[q][k][b] = int'(ref_post[q][k][b]);
              end
            end
            count[q]++;
            for (int k = 0; k < NUM_PHASES; k++) begin
              for (int b = 0; b < WORD_BITS; b++) sum[q][k][b] += delta_value(i, r, m, k, b);
            end
          end
        end
      end
    end
    foreach (count[q]) begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        for (int b = 0; b < WORD_BITS; b++) begin
          int v;
          v = sum[q][k][b];
          if (count[q] > 1) begin
            int b3_first;
            int b0_first;
            b3_first = int'(ref_post[q][k][b]) + delta_value((s - q - 4) / 3, q + 3, 3, k, b);
            b0_first = int'(ref_post[q][k][b]) + delta_value((s - q - 1) / 3, q, 0, k, b);
            if (v > POST_MAX) cnt_pair_high++;
            if (v < -POST_MAX) cnt_pair_low++;
            // A limit after either delta alone would give another result
            if ((b3_first > POST_MAX || b3_first < -POST_MAX || b0_first > POST_MAX ||
                 b0_first < -POST_MAX) && v <= POST_MAX && v >= -POST_MAX)
              cnt_pair_order++;
          end
          if (v > POST_MAX) begin
            v = POST_MAX;
            cnt_saturated++;
          end
          if (v < -POST_MAX) begin
            v = -POST_MAX;
            cnt_saturated++;
          end
          ref_post[q][k][b] = byte'(v);
        end
      end
    end
  endfunction

  function automatic void check_exit();
    int p;
    bit expect_valid;
    p = slot_now - EXIT_SLOTS;
    expect_valid = tracked(p) ? exp_tag[p].valid : 1'b0;
    check(exitp.valid == expect_valid, $sformatf("exit valid %0b for position %0d", exitp.valid, p
          ));
    if (!expect_valid || !exitp.valid) return;
    cnt_exit_words++;
    check(int'(exitp.phase) == phase_now, "exit phase");
    check(exitp.tag == exp_tag[p], $sformatf(
          "exit tag of position %0d: %h, expected %h", p, exitp.tag, exp_tag[p]));
    begin
      tb_record_t rec;
      rec = record_at(p, N_PROC);
      check(exitp.desc == rec.desc, $sformatf(
            "exit descriptor of position %0d: %h, expected %h", p, exitp.desc, rec.desc));
      check(int'(exitp.hist_bin) == rec.bin, $sformatf(
            "exit bin of row block %0d: %0d, expected %0d", p, exitp.hist_bin, rec.bin));
      check(int'(exitp.updates) == rec.updates, $sformatf(
            "exit update count of row block %0d: %0d, expected %0d", p, exitp.updates, rec.updates));
    end
    begin
      bit ok_hard;
      bit ok_zero;
      bit ok_chan;
      int corr;
      ok_hard = 1'b1;
      ok_zero = 1'b1;
      ok_chan = 1'b1;
      corr = 0;
      for (int b = 0; b < WORD_BITS; b++) begin
        bit hard;
        hard = ref_post[p][phase_now][b] < 0;
        if (exitp.hard[b] != hard) ok_hard = 1'b0;
        if (exitp.zero[b] != (ref_post[p][phase_now][b] == 0)) ok_zero = 1'b0;
        if (exitp.chan_sign[b] != ref_chan[p][phase_now][b]) ok_chan = 1'b0;
        if (hard != ref_chan[p][phase_now][b]) corr++;
      end
      check(ok_hard, $sformatf("exit hard decisions of position %0d word %0d", p, phase_now));
      check(ok_zero, $sformatf("exit zero flags of position %0d word %0d", p, phase_now));
      check(ok_chan, $sformatf("exit channel signs of position %0d word %0d", p, phase_now));
      if (exp_tag[p].term) begin
        int info_bits;
        int negative_bits;
        info_bits = 0;
        negative_bits = 0;
        for (int b = 0; b < WORD_BITS; b++) begin
          if (info_column(exp_tag[p].slot, phase_now, b / Z)) begin
            info_bits++;
            if (ref_chan[p][phase_now][b]) negative_bits++;
          end
        end
        if (info_bits > 0 && negative_bits == info_bits) cnt_term_negative++;
      end
      // Counters move once per position, at its last word
      if (phase_now == 0) pos_corr = 0;
      pos_corr += corr;
      if (phase_now == NUM_PHASES - 1) exp_corr.push_back(pos_corr);
    end
    if (phase_now == NUM_PHASES - 1 && exp_desc[p].valid && !exp_desc[p].skip) begin
      exp_hist.push_back(bin_expected(p));
      exp_updates.push_back(record_at(p, N_PROC).updates);
      count_record_cases(p);
    end
  endfunction

  function automatic void check_events();
    if (ev.exit_valid) begin
      if (exp_corr.size() == 0) begin
        fail("exit event without an exit word");
      end else begin
        int corr;
        corr = exp_corr.pop_front();
        check(int'(ev.corr_bits) == corr, $sformatf(
              "corrected bits %0d, expected %0d", ev.corr_bits, corr));
        check(int'(ev.dec_bits) == POS_BITS, "decoded bits per position");
      end
    end
    if (ev.hist_valid) begin
      if (exp_hist.size() == 0) begin
        fail("histogram event without a row block");
      end else begin
        int bin;
        int updates;
        bin     = exp_hist.pop_front();
        updates = exp_updates.pop_front();
        check(int'(ev.hist_bin) == bin, $sformatf(
              "histogram bin %0d, expected %0d", ev.hist_bin, bin));
        check(int'(ev.updates) == updates, $sformatf(
              "update count %0d, expected %0d", ev.updates, updates));
      end
    end
    // The event follows the last word by three cycles
    check(exp_corr.size() <= 1, "exit event latency");
    if (rxctl.slot_invalid) dut_invalid++;
    if (ev.rx_switch) dut_switch++;
    if (ev.unannounced) dut_unannounced++;
    if (rxctl.unannounced) dut_rx_unannounced++;
  endfunction

  // Slots that must be in use at cycle c: window records and the exit margin
  function automatic bit [1:0] busy_expected(int c);
    bit [1:0] busy;
    busy = '0;
    if (!in_epoch && !(top_pos >= 0)) return busy;
    for (int p = 0; p <= top_pos; p++) begin
      int last_exit;
      last_exit = pos_exit[p] + NUM_PHASES - 1;
      if (exp_tag[p].valid && pos_entry[p] <= c - 1 && c <= last_exit + MARGIN) begin
        if (!pos_dead[p]) busy[exp_tag[p].slot] = 1'b1;
      end
    end
    return busy;
  endfunction

  function automatic void check_status(bit [1:0] claim_ref);
    bit [1:0] must;
    bit [1:0] may;
    must = busy_hist[0];
    if (arm_ref.valid) must[arm_ref.slot] = 1'b1;
    may = must | busy_hist[1] | busy_hist[2] | busy_hist[3];
    check((rxctl.in_use & must) == must, $sformatf("in_use %b, required %b", rxctl.in_use, must));
    check((rxctl.in_use & ~may) == '0, $sformatf("in_use %b, allowed %b", rxctl.in_use, may));
    check(rxctl.claim == claim_ref, $sformatf("claim %b, expected %b", rxctl.claim, claim_ref));
    check(rxctl.armed == arm_ref.valid, "armed");
    check(rxctl.running == (run_ref && s_valid[cycle]), "running");
    check(rxctl.rx_slot == rx_slot_ref, "rx_slot");
  endfunction

  // Frame rules on the entering word
  function automatic bit [1:0] enter_word();
    bit      [1:0] claim;
    tb_arm_t       seen;
    int            d;
    int            word;
    int            pos;
    int            k;
    int            p;
    bit            term_now;
    claim = '0;
    seen  = arm_ref;

    // An arm 13 to 15 frames ahead of the next frame to enter is dropped
    if (s_arm[cycle]) begin
      int next_idx;
      next_idx = (fr_idx + 1) % 16;
      if (enters_valid(cycle) && s_word[cycle-ENTRY_DELAY] == 0 && s_lock_start[cycle-ENTRY_DELAY])
        next_idx = 0;
      if ((s_arm_frame[cycle] - next_idx + 16) % 16 >= 13) begin
        cnt_late_arms++;
      end else begin
        seen = '{valid: 1'b1, slot: s_arm_slot[cycle], frame: s_arm_frame[cycle]};
      end
    end

    if (enters_valid(cycle)) begin
      d    = cycle - ENTRY_DELAY;
      word = s_word[d];
      pos  = word / NUM_PHASES;
      k    = word % NUM_PHASES;

      if (s_lock_start[d]) begin
        in_epoch   = 1'b1;
        epoch_base = cycle;
        top_pos    = -1;
        for (int q = 0; q < MAX_POS; q++) pos_dead[q] = 1'b0;
      end else if (!in_epoch) begin
        // Words that resume after a flush without a lock start keep the old
        // slot numbering, because the timer stays in phase with them.
        in_epoch = 1'b1;
      end
      p = (cycle - epoch_base) / NUM_PHASES;
      check((cycle - epoch_base) % NUM_PHASES == k, "entry phase of the schedule");

      if (word == 0) begin
        int idx;
        bit arm_hit;
        bit slot;
        bit valid;
        idx        = s_lock_start[d] ? 0 : (fr_idx + 1) % 16;
        arm_hit    = seen.valid && seen.frame == idx;
        slot       = s_hit[d] ? s_pol[d] : (arm_hit ? seen.slot : fr_slot);
        valid      = s_slot_valid[cycle][slot];
        fr_priming = s_lock_start[d] || !fr_valid;
        fr_chain   = valid && !fr_priming && (slot != fr_slot);
        if (!valid) cnt_invalid++;
        if (valid) cnt_frames_valid++;
        if (valid && fr_priming) cnt_priming++;
        if (fr_chain) cnt_switch++;
        if (fr_chain && !(arm_hit && seen.slot == slot)) cnt_unannounced++;
        if (valid && fr_priming && fr_flushed && !s_lock_start[d]) cnt_resumed++;
        if (valid) claim[slot] = 1'b1;
        if (arm_hit) seen.valid = 1'b0;
        fr_idx      = idx;
        fr_slot     = slot;
        fr_valid    = valid;
        if (valid && !fr_priming && fr_valid && SLOT_MEMORY[slot] != fr_mem) cnt_mem_switch++;
        fr_term     = 1'b0;
        fr_mem      = SLOT_MEMORY[slot];
        fr_flushed  = 1'b0;
        run_ref     = valid;
        rx_slot_ref = slot;
      end

      // Rule 5 at position 12 - M, with the AW result of whichever word of
      // the next frame the aligner delivers then
      if (word == (POS_PER_FRAME - fr_mem) * NUM_PHASES) begin
        bit n_arm;
        bit n_slot;
        n_arm   = seen.valid && seen.frame == (fr_idx + 1) % 16;
        n_slot  = s_hit[cycle] ? s_pol[cycle] : (n_arm ? seen.slot : fr_slot);
        fr_term = s_valid[cycle] && (n_slot != fr_slot);
        if (fr_term) cnt_term++;
        if (fr_term && fr_valid) cnt_term_mem[fr_mem]++;
      end
      term_now = fr_term && pos >= POS_PER_FRAME - fr_mem;

      if (k == 0) begin
        // DEC values of the tag cycle, one slot before entry
        int tag_cycle;
        tag_cycle = cycle >= NUM_PHASES ? cycle - NUM_PHASES : 0;
        for (int q = top_pos + 1; q < p; q++) pos_dead[q] = 1'b1;
        top_pos = p;
        pos_entry[p] = cycle;
        pos_exit[p] = epoch_base + NUM_PHASES * (p + EXIT_SLOTS);
        exp_tag[p] = '{
            valid: fr_valid,
            slot: fr_slot,
            deliver: fr_valid && !fr_priming,
            term: term_now,
            last_frame: term_now,
            chain_start: fr_chain && pos == 0,
            memory: MEM_W'(fr_mem),
            frame_idx: FRAME_IDX_W'(fr_idx),
            pos: POS_W'(pos)
        };
        exp_desc[p] = '{
            valid: fr_valid,
            slot: fr_slot,
            skip: fr_priming && pos < fr_mem,
            mask_b1: fr_chain && pos == 0,
            mask_b2: fr_chain && pos < 2,
            mask_b3: fr_chain && pos < 3,
            iters: ITER_W'(s_iters[tag_cycle]),
            offset: OFFSET_W'(s_offset[tag_cycle]),
            early_stop: s_early_stop[tag_cycle],
            prev_sat: 1'b0,
            stop: 1'b0
        };
      end

      for (int b = 0; b < WORD_BITS; b++) begin
        int llr;
        llr = llr_at(d, b);
        ref_chan[p][k][b] = llr < 0;
        if (term_now && info_column(fr_slot, k, b / Z)) ref_post[p][k][b] = byte'(KNOWN_ZERO_POST);
        else ref_post[p][k][b] = byte'(llr);
      end
    end

    if (flush_at(cycle)) begin
      if (in_epoch && phase_now >= 0 && cycle >= ENTRY_DELAY && s_valid[cycle-ENTRY_DELAY])
        cnt_flush_phase[phase_now]++;
      seen.valid = 1'b0;
      fr_valid   = 1'b0;
      fr_term    = 1'b0;
      fr_flushed = 1'b1;
      if (in_epoch) begin
        for (int q = 0; q <= top_pos; q++) begin
          if (pos_exit[q] + NUM_PHASES - 1 > cycle) pos_dead[q] = 1'b1;
        end
      end
      in_epoch = 1'b0;
    end
    arm_ref = seen;
    return claim;
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================
  always @(posedge clk) begin
    bit [1:0] claim_ref;
    if (!rst) begin
      if (in_epoch && cycle >= epoch_base) begin
        slot_now  = (cycle - epoch_base) / NUM_PHASES;
        phase_now = (cycle - epoch_base) % NUM_PHASES;
      end else begin
        slot_now  = -1000;
        phase_now = -1;
      end

      // Observations of this cycle
      if (in_epoch) check_reads();
      else begin
        for (int i = 0; i < N_PROC; i++)
        check(!rd_desc[i].valid, "rd_desc valid outside the epoch");
      end
      check_events();
      check_exit();

      // Rules for the word entering now, then the slot-end write-backs
      busy_hist[3] = busy_hist[2];
      busy_hist[2] = busy_hist[1];
      busy_hist[1] = busy_hist[0];
      busy_hist[0] = busy_expected(cycle);
      begin
        tb_arm_t arm_before;
        bit      run_before;
        bit      slot_before;
        arm_before  = arm_ref;
        run_before  = run_ref;
        slot_before = rx_slot_ref;
        claim_ref   = enter_word();
        check_claim(claim_ref, arm_before, run_before, slot_before);
      end
      if (in_epoch && phase_now == NUM_PHASES - 1) apply_updates(slot_now - 2);
    end

    // Stimulus of the next cycle
    cycle <= cycle + 1;
    rst   <= (cycle + 1) < RESET_CYCLES;
    drive(cycle + 1);
  end

  function automatic void check_claim(bit [1:0] claim_ref, tb_arm_t arm_before, bit run_before,
                                      bit slot_before);
    tb_arm_t keep;
    bit      run_keep;
    bit      slot_keep;
    keep        = arm_ref;
    run_keep    = run_ref;
    slot_keep   = rx_slot_ref;
    arm_ref     = arm_before;
    run_ref     = run_before;
    rx_slot_ref = slot_before;
    check_status(claim_ref);
    arm_ref     = keep;
    run_ref     = run_keep;
    rx_slot_ref = slot_keep;
  endfunction

  // Inputs for cycle c, applied after this edge
  task automatic drive(int c);
    llr_word_t llr;
    for (int b = 0; b < WORD_BITS; b++) llr[b] = llr_t'(llr_at(c, b));
    rx.llr         <= llr;
    rx.valid       <= s_valid[c];
    rx.word_idx    <= WORD_IDX_W'(s_word[c]);
    rx.aw_hit      <= s_hit[c];
    rx.aw_polarity <= s_pol[c];
    rx.lock_start  <= s_lock_start[c];
    arm.arm        <= s_arm[c];
    arm.slot       <= s_arm_slot[c];
    arm.frame_idx  <= FRAME_IDX_W'(s_arm_frame[c]);
    cfg.slot_valid <= s_slot_valid[c];
    cfg.iters      <= ITER_W'(s_iters[c]);
    cfg.offset     <= OFFSET_W'(s_offset[c]);
    cfg.early_stop <= s_early_stop[c];
    for (int i = 0; i < N_PROC; i++) begin
      int s;
      s = (in_epoch && c >= epoch_base) ? (c - epoch_base) / NUM_PHASES : -1000;
      row_block[i] <= s - 3 * i - 1;
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    build_schedule();
    cycle         = 0;
    rst           = 1'b1;
    errors        = 0;
    checks        = 0;
    cnt_late_arms = 0;
    cnt_resumed   = 0;
    cnt_term_negative = 0;
    for (int m = 0; m <= MAX_MEMORY; m++) cnt_term_mem[m] = 0;
    cnt_mem_switch = 0;
    cnt_shared_reads = 0;
    cnt_pair_high = 0;
    cnt_pair_low = 0;
    cnt_pair_order = 0;
    for (int i = 0; i < N_PROC; i++) cnt_stop_at[i] = 0;
    cnt_pairs_no_stop = 0;
    cnt_unread_sat = 0;
    cnt_masked_bin = 0;
    cnt_update_total = 0;
    fr_mem        = MIN_MEMORY;
    for (int k = 0; k < NUM_PHASES; k++) cnt_flush_phase[k] = 0;
    in_epoch      = 1'b0;
    top_pos       = -1;
    arm_ref       = '{valid: 1'b0, slot: 1'b0, frame: 0};
    fr_idx        = 0;
    fr_slot       = 1'b0;
    fr_valid      = 1'b0;
    fr_flushed    = 1'b0;
    run_ref       = 1'b0;
    rx_slot_ref   = 1'b0;
    for (int j = 0; j < 4; j++) busy_hist[j] = '0;
    cfg.prof = '0;
    cfg.prof[0].rows = 3'd4;
    cfg.prof[1].rows = 3'd3;
    cfg.prof[0].memory = MEM_W'(SLOT_MEMORY[0]);
    cfg.prof[1].memory = MEM_W'(SLOT_MEMORY[1]);
    cfg.tx_en = 1'b0;
    cfg.rx_en = 1'b1;
    cfg.tx_start_slot = 1'b0;
    cfg.tx_rst = 1'b0;
    cfg.rx_rst = 1'b0;

    wait (cycle == last_cycle);
    @(posedge clk);

    // Event totals
    check(dut_invalid == cnt_invalid, $sformatf(
          "invalid-slot events %0d, expected %0d", dut_invalid, cnt_invalid));
    check(dut_switch == cnt_switch, $sformatf(
          "switch events %0d, expected %0d", dut_switch, cnt_switch));
    check(dut_unannounced == cnt_unannounced, $sformatf(
          "unannounced events %0d, expected %0d", dut_unannounced, cnt_unannounced));
    check(dut_rx_unannounced == cnt_unannounced, "unannounced flags");
    check(exp_corr.size() <= 1 && exp_hist.size() <= 1 && exp_updates.size() <= 1,
          "exit events left over");

    // The sequence must have reached every rule
    check(cnt_invalid >= 2, "coverage: invalid frames");
    check(cnt_priming >= 3, "coverage: priming frames");
    check(cnt_switch >= 4, "coverage: chain starts");
    check(cnt_unannounced >= 1 && cnt_unannounced < cnt_switch,
          "coverage: announced and unannounced");
    check(cnt_term >= 4, "coverage: terminated frames");
    check(cnt_saturated > 0, "coverage: saturated write-backs");
    check(cnt_late_arms >= 2, "coverage: late arms");
    check(cnt_resumed >= 1, "coverage: priming after a flush without lock start");
    for (int k = 0; k < NUM_PHASES; k++) begin
      check(cnt_flush_phase[k] >= 1, $sformatf("coverage: flush as a phase %0d word enters", k));
    end
    check(cnt_term_negative >= 4 * (NUM_PHASES - 1),
          "coverage: termination words received with negative information LLRs");
    check(cnt_term_mem[MIN_MEMORY] >= 1 && cnt_term_mem[MAX_MEMORY] >= 1,
          "coverage: terminated frames of each memory");
    check(cnt_mem_switch >= 2, "coverage: chain starts that change the memory");
    check(N_PROC < 2 || cnt_shared_reads > 0, "coverage: B3 reads of the shared cell");
    check(N_PROC < 2 || (cnt_pair_high > 0 && cnt_pair_low > 0),
          "coverage: two-delta taps limited at 127 and at -127");
    check(N_PROC < 2 || cnt_pair_order > 0,
          "coverage: two-delta taps that one limit per delta would change");
    check(cnt_stop_at[1] >= 1, "coverage: row blocks stopped at processor 1");
    check(cnt_stop_at[N_PROC-1] >= 1, "coverage: row blocks stopped at the last processor");
    check(cnt_pairs_no_stop >= 1, "coverage: satisfied pairs with early stopping off");
    check(cnt_unread_sat >= 1, "coverage: satisfied flags of processors that did not read");
    check(cnt_masked_bin >= 1, "coverage: bins that the read rule moves");

    $display(
        "frames valid %0d, priming %0d, invalid %0d, chain starts %0d, unannounced %0d, terminated %0d",
        cnt_frames_valid, cnt_priming, cnt_invalid, cnt_switch, cnt_unannounced, cnt_term);
    $display("exit words %0d, updates %0d, saturations %0d, late arms %0d, resumed %0d, checks %0d",
             cnt_exit_words, cnt_updates, cnt_saturated, cnt_late_arms, cnt_resumed, checks);
    $display("terminated by memory 2 %0d, 3 %0d, memory changes %0d, shared reads %0d",
             cnt_term_mem[MIN_MEMORY], cnt_term_mem[MAX_MEMORY], cnt_mem_switch, cnt_shared_reads);
    $display("two-delta taps limited high %0d, low %0d, order-sensitive %0d", cnt_pair_high,
             cnt_pair_low, cnt_pair_order);
    $display("stops at processor 1 %0d, at the last %0d, pairs unstopped %0d, unread sat %0d",
             cnt_stop_at[1], cnt_stop_at[N_PROC-1], cnt_pairs_no_stop, cnt_unread_sat);
    $display("bins moved by the read rule %0d, row-block updates %0d", cnt_masked_bin,
             cnt_update_total);
    $display("flushes by phase %0d %0d %0d %0d %0d %0d, negative termination words %0d",
             cnt_flush_phase[0], cnt_flush_phase[1], cnt_flush_phase[2], cnt_flush_phase[3],
             cnt_flush_phase[4], cnt_flush_phase[5], cnt_term_negative);
    if (errors == 0) $display("PASS tb_wmem N_PROC=%0d Z=%0d", N_PROC, Z);
    else $display("FAIL tb_wmem N_PROC=%0d Z=%0d: %0d errors", N_PROC, Z, errors);
    $finish;
  end

endmodule
