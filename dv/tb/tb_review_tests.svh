// ============================================================================
// tb_review_tests.svh : top-level tests of memory-3 chain boundaries
// ============================================================================

// ============================================================================
// Common helpers
// ============================================================================
// Frames of the model around its lock starts, to show which frame primed
task automatic show_lock_starts();
  longint frames;
  frames = scw_dpi_rx_frames(rx_model);
  for (longint n = 0; n < frames; n++) begin
    int     slot, valid, deliver, lock_start, blocks;
    longint closing;
    if (scw_dpi_rx_frame(rx_model, n, slot, valid, deliver, lock_start, closing, blocks) == 0)
      continue;
    if (lock_start == 0) continue;
    for (longint k = n - 1; k <= n + 2 && k < frames; k++) begin
      if (k < 0) continue;
      if (scw_dpi_rx_frame(rx_model, k, slot, valid, deliver, lock_start, closing, blocks) == 0)
        continue;
      $display("frame: model frame %0d slot %0d valid %0d deliver %0d lock start %0d",
               k, slot, valid, deliver, lock_start);
      $display("frame: model frame %0d closing word %0d blocks %0d", k, closing, blocks);
    end
  end
endtask

// Arms a switch with lead 8 and returns the last frame of the chain it ends,
// counted from the first TX word
task automatic arm_for_last_frame(output int target, output int last_frame);
  longint unsigned accepted_at;
  arm_when_allowed(MIN_LEAD, target);
  accepted_at = cycle;
  last_frame = frame_taking_arm(accepted_at) + MIN_LEAD - 1;
endtask

task automatic finish_boundary_run(int target);
  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  apb.read_ok(REG_STATUS, apb.status);
  if (apb.status[ST_RX_SLOT] != target[0]) fail("receive path not on the new slot");
  show_lock_starts();
  $display("review: RX_SWITCHES %0d, UNANNOUNCED %0d, UNCORR_POS %0d, %0d blocks marked",
           apb.counters[CNT_RX_SWITCHES], apb.counters[CNT_UNANNOUNCED],
           apb.counters[CNT_UNCORR_POS], sink.marked);
endtask

// ============================================================================
// last_frame_disturb
// ============================================================================
// A switch ends the first chain. Word +at_word of frame +at_frame, counted
// from that chain's last frame, starts a line gap of +hold words (mode gap)
// or an RX reset of +hold cycles (mode rx). By default the disturbance starts
// at the first termination position, M being the memory of the first chain.
// With mode rx, at_frame -3 and a short hold, the reset ends between the AW
// of frame L-3 and that of L-2, so the last frame L primes the window and
// the next frame starts the new chain unannounced. Every block and counter
// is compared with the model.
task automatic test_last_frame_disturb();
  int     target;
  int     last_frame;
  int     memory;
  int     at_frame = 0;
  int     at_word = -1;
  int     hold = 5 * WORDS_PER_FRAME;
  longint start_tag;
  void'($value$plusargs("at_frame=%d", at_frame));
  void'($value$plusargs("at_word=%d", at_word));
  void'($value$plusargs("hold=%d", hold));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  memory = memory_of(arg_prof);
  if (at_word < 0) at_word = NUM_PHASES * (POS_PER_FRAME - memory);
  arm_for_last_frame(target, last_frame);
  start_tag = tx_tag(last_frame + at_frame, at_word);
  $display("review: memory %0d, last frame %0d, %s of %0d from frame %0d word %0d", memory,
           last_frame, arg_mode, hold, last_frame + at_frame, at_word);

  if (arg_mode == "rx") begin
    // The line takes a few cycles, so the reset begins on the word itself
    wait_for_cycle(longint'(start_tag) + line.delay);
    sb.allow_gap();
    apb.ctrl_write(1, 1, 0, 0, 1);
    wait_cycles(hold);
    apb.ctrl_write(1, 1, 0, 0, 0);
  end else begin
    sb.allow_gap();
    line.burst_tag   = start_tag;
    line.burst_kind  = BURST_GAP;
    line.burst_words = hold;
  end

  wait_tx_slot(target, MIN_LEAD + 2);
  wait_frames(hold / WORDS_PER_FRAME + 1);
  wait_status(ST_RX_LOCK, 1, 12);
  if (arg_mode != "rx" && !line.burst_done) fail("line gap never sent");
  finish_boundary_run(target);
endtask

// ============================================================================
// boundary_zero
// ============================================================================
// A zero-LLR burst of +words words starts at word +at_word of the last frame
// of the first chain and may run into the first frame of the new chain,
// whose first row blocks mask the old chain's positions. No block may be
// lost, and every block is compared with the model.
task automatic test_boundary_zero();
  int target;
  int last_frame;
  int at_word = (POS_PER_FRAME - 1) * NUM_PHASES;
  int words = 4 * NUM_PHASES;
  void'($value$plusargs("at_word=%d", at_word));
  void'($value$plusargs("words=%d", words));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  arm_for_last_frame(target, last_frame);
  line.burst_kind  = BURST_ZERO;
  line.burst_words = words;
  line.burst_tag   = tx_tag(last_frame, at_word);
  $display("review: memory %0d to %0d, zero burst of %0d words from frame %0d word %0d",
           memory_of(arg_prof), memory_of(partner_prof(arg_prof)), words, last_frame, at_word);

  wait_tx_slot(target, MIN_LEAD + 2);
  finish_boundary_run(target);
  if (!line.burst_done) fail("zero burst never sent");
  if (sb.lost != 0) fail("blocks lost around the zero burst");
  check_switches(1);
endtask

// ============================================================================
// late_vote
// ============================================================================
// Lead 8. Words 1 to 5 of position 0 are erased in the first +lost frames
// that announce, so that their overheads are untrusted and the third
// agreeing announcement carries countdown 8 - lost - 2. The AW of the target
// frame T is erased, so T takes its slot from the arm alone, and the
// information words of the termination positions of T-1 are erased, so that
// they decode only as the known zeros of rule 5. With 3 processors and lost
// 4 the arm becomes visible one slot before rule 5 of T-1 under memory 3,
// and the chain start of T must be counted as announced.
task automatic test_late_vote();
  int              target;
  int              lost = 4;
  int              memory;
  int              first_frame;
  int              target_frame;
  int              countdown;
  longint unsigned accepted_at;
  void'($value$plusargs("lost=%d", lost));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  memory = memory_of(arg_prof);
  arm_when_allowed(MIN_LEAD, target);
  accepted_at  = cycle;
  first_frame  = frame_taking_arm(accepted_at);
  target_frame = first_frame + MIN_LEAD;
  countdown    = MIN_LEAD - lost - 2;
  for (int f = 0; f < lost; f++)
    line.add_erasure(tx_tag(first_frame + f, 1), NUM_PHASES - 1, WORD_BITS, 0);
  line.add_erasure(tx_tag(target_frame - 1, NUM_PHASES * (POS_PER_FRAME - memory)),
                   NUM_PHASES * memory, WORD_BITS, 1);
  line.add_erasure(tx_tag(target_frame, 0), 1, AW_BITS, 0);
  $display("vote: memory %0d, %0d announcements erased, third vote at countdown %0d",
           memory, lost, countdown);
  $display("vote: target frame %0d", target_frame);

  wait_tx_slot(target, MIN_LEAD + 2);
  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  for (int index = 0; index < scw_dpi_rx_arms(rx_model); index++) begin
    int     slot;
    longint after;
    void'(scw_dpi_rx_arm(rx_model, index, slot, after));
    $display("vote: model arm %0d for slot %0d visible after cycle %0d", index, slot, after);
  end
  $display("vote: RX_SWITCHES %0d, UNANNOUNCED %0d, UNCORR_POS %0d, %0d blocks marked",
           apb.counters[CNT_RX_SWITCHES], apb.counters[CNT_UNANNOUNCED],
           apb.counters[CNT_UNCORR_POS], sink.marked);

  // Functional Specification, section 5.5: at 3 processors a third vote with
  // countdown 2 or more is in time for both rules
  if (N_PROC == 3 && countdown >= 2) check_switches(1);
endtask

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "last_frame_disturb": test_last_frame_disturb();
    "boundary_zero":      test_boundary_zero();
    "late_vote":          test_late_vote();
    default:              found = 0;
  endcase
endtask
