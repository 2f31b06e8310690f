// ============================================================================
// tb_memory_tests.svh : top-level tests of coupling memory 3
// ============================================================================

// ============================================================================
// Common helpers
// ============================================================================
// Frame of the first TX chain that takes an arm accepted in cycle accepted_at
function automatic int frame_taking_arm(longint unsigned accepted_at);
  longint unsigned chain_start;
  chain_start = tx_first_word - TX_MAP_LEAD;
  return int'((frame_start_after(chain_start, accepted_at + 1) - chain_start) / WORDS_PER_FRAME);
endfunction

// Source tag of word w of TX frame f, counted from the first TX word
function automatic longint tx_tag(int frame, int word);
  return longint'(tx_first_word) + longint'(frame) * WORDS_PER_FRAME + word;
endfunction

task automatic check_switches(int made);
  if (apb.counters[CNT_RX_SWITCHES] != made)
    fail($sformatf("%0d receive switches counted, %0d made", apb.counters[CNT_RX_SWITCHES], made));
  if (apb.counters[CNT_UNANNOUNCED] != 0) fail("switch counted as unannounced");
endtask

// ============================================================================
// arm_lead7
// ============================================================================
// Under each memory in turn, an arm with lead 7 is refused although the chain
// is long enough for it, and the arm with lead 8 that follows is accepted.
task automatic test_arm_lead7();
  logic [31:0] data;
  bit          err;
  int          rounds = 2;
  void'($value$plusargs("rounds=%d", rounds));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);

  for (int round = 0; round < rounds; round++) begin
    int target;
    int limit;
    int memory;
    do begin
      read_status(data);
      limit = chain_limit(int'(data[ST_TX_SLOT]));
    end while (int'(data[ST_CHAIN_FRAMES+:8]) + MIN_LEAD - 1 < limit || data[ST_TX_PENDING]);
    target = data[ST_TX_SLOT] ? 0 : 1;
    memory = memory_of(slot_id[data[ST_TX_SLOT]]);
    apb.write_ok(REG_ERR, 32'(1 << ERR_ARM_REFUSED));

    apb.scw_prof_arm(target, MIN_LEAD - 1, err);
    if (!err) fail($sformatf("arm with lead 7 accepted under memory %0d", memory));
    apb.read_ok(REG_ERR, data);
    if (!data[ERR_ARM_REFUSED]) fail("ERR.ARM_REFUSED not set by the arm with lead 7");
    read_status(data);
    if (data[ST_TX_PENDING] || data[ST_COUNTDOWN+:4] != 0)
      fail($sformatf("refused arm left STATUS 0x%08h", data));

    apb.scw_prof_arm(target, MIN_LEAD, err);
    if (err) fail($sformatf("arm with lead 8 refused under memory %0d", memory));
    $display("arm: lead 7 refused and lead 8 accepted under memory %0d, chain limit %0d", memory,
             limit);
    wait_tx_slot(target, MIN_LEAD + 2);
  end

  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  check_switches(rounds);
endtask

// ============================================================================
// term_burst
// ============================================================================
// A zero-LLR burst covers the M termination positions of the last frame of
// the first chain, M being the memory of that chain. Their information bits
// enter as known zeros, so only parity LLRs are lost.
task automatic test_term_burst();
  int              target;
  int              lead = MIN_LEAD;
  int              memory;
  int              last_frame;
  longint unsigned accepted_at;
  longint          uncorr_before;
  void'($value$plusargs("lead=%d", lead));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  apb.scw_status();
  uncorr_before = longint'(apb.counters[CNT_UNCORR_POS]);

  memory = memory_of(arg_prof);
  arm_when_allowed(lead, target);
  accepted_at = cycle;
  last_frame = frame_taking_arm(accepted_at) + lead - 1;
  line.burst_kind = BURST_ZERO;
  line.burst_words = NUM_PHASES * memory;
  line.burst_tag = tx_tag(last_frame, NUM_PHASES * (POS_PER_FRAME - memory));
  wait_tx_slot(target, lead + 2);
  wait_frames(2 * N_PROC / 3 + 8);
  drain();

  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_switches(1);
  if (!line.burst_done) fail("zero burst never sent");
  if (sb.lost != 0) fail("blocks lost around the termination burst");
  $display("burst: memory %0d, frame %0d positions %0d to 11 zero, UNCORR_POS %0d to %0d",
           memory, last_frame, POS_PER_FRAME - memory, uncorr_before,
           apb.counters[CNT_UNCORR_POS]);
  $display("burst: %0d blocks marked", sink.marked);
endtask

// ============================================================================
// switch_r10
// ============================================================================
// Lead 8. The second announcing frame loses its overhead to a zero-LLR burst
// over position 0 and half of position 1, and the alignment word of the
// target frame T is erased, so T's slot comes from the arm alone. The
// information words (0 to 4) of the termination positions of T-1 are erased
// too, so that they decode only with the known zeros that the arm's rule 5
// gives them, and an arm that comes too late leaves blocks of T-1 marked.
// Only the frame whose overhead was erased and the frame before it, whose
// last positions its failing first row blocks cover, may hold marked blocks.
localparam int R10_BURST_WORDS = 9;

task automatic test_switch_r10();
  int              target;
  int              lead = MIN_LEAD;
  int              memory;
  int              erased_frame;
  int              target_frame;
  longint unsigned accepted_at;
  longint          erased_tag;
  longint          erased_frame_number = -1;
  int              other_marks = 0;
  int              erased_marks = 0;
  longint          aw_miss_before;
  void'($value$plusargs("lead=%d", lead));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  record_tags = 1;
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  apb.scw_status();
  aw_miss_before = longint'(apb.counters[CNT_AW_MISS]);

  memory = memory_of(arg_prof);
  arm_when_allowed(lead, target);
  accepted_at = cycle;
  erased_frame = frame_taking_arm(accepted_at) + 1;
  target_frame = frame_taking_arm(accepted_at) + lead;
  erased_tag = tx_tag(erased_frame, 0);
  line.burst_kind = BURST_ZERO;
  line.burst_words = R10_BURST_WORDS;
  line.burst_tag = erased_tag;
  line.add_erasure(tx_tag(target_frame - 1, NUM_PHASES * (POS_PER_FRAME - memory)),
                   NUM_PHASES * memory, WORD_BITS, 1);
  line.add_erasure(tx_tag(target_frame, 0), 1, AW_BITS, 0);
  wait_tx_slot(target, lead + 2);
  wait_frames(2 * N_PROC / 3 + 8);
  drain();

  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_switches(1);
  if (!line.burst_done) fail("zero burst never sent");
  if (line.erases != (NUM_PHASES - 1) * memory + 1) fail("erasures not all sent");
  // The burst also erases the alignment word of its own frame
  if (longint'(apb.counters[CNT_AW_MISS]) < aw_miss_before + 2)
    fail($sformatf("AW_MISS moved by %0d, 2 wanted for the two erased alignment words",
                   longint'(apb.counters[CNT_AW_MISS]) - aw_miss_before));
  if (sb.lost != 0) fail("blocks lost");

  // The model frame whose word 0 closes just after the burst's first word
  if (rx_cycle_of_tag.exists(erased_tag)) begin
    for (longint number = 0; number < scw_dpi_rx_frames(rx_model); number++) begin
      longint closing;
      closing = model_closing(number);
      if (closing > longint'(rx_cycle_of_tag[erased_tag]) &&
          closing <= longint'(rx_cycle_of_tag[erased_tag]) + 2) begin
        erased_frame_number = number;
        break;
      end
    end
  end
  if (erased_frame_number < 0) fail("the frame of the erased overhead was not found in the model");
  foreach (marked_frames[i]) begin
    if (marked_frames[i] == erased_frame_number) erased_marks++;
    else if (marked_frames[i] != erased_frame_number - 1) other_marks++;
  end
  if (erased_marks == 0)
    fail("no block of the erased frame marked, so its announcement was not lost");
  if (other_marks != 0)
    fail($sformatf("%0d blocks marked outside the erased frame and the frame before it",
                   other_marks));
  $display("r10: memory %0d lead %0d, %0d blocks marked in model frame %0d and the frame before",
           memory, lead, marked_frames.size(), erased_frame_number);
  for (int index = 0; index < scw_dpi_rx_arms(rx_model); index++) begin
    int     slot;
    longint after;
    void'(scw_dpi_rx_arm(rx_model, index, slot, after));
    $display("r10: model arm %0d for slot %0d visible after cycle %0d", index, slot, after);
  end
endtask

// ============================================================================
// tx_reset_last_frame
// ============================================================================
// TX_SRST is written so that its access falls +offset cycles after the frame
// start of frame L+1 on tx_data. Frame L is then the last whole frame on the
// line and L+1 the last frame whose word 0 was sent (H in the Interface
// Specification, section 4.3). The receive side loses lock on the gap. At 12
// processors no block of H leaves at Z = 40 and at most its block 0 at
// Z = 160, whatever the memory, and every block of L and of the frames
// before it leaves. Every delivery is also compared with the model. A STATUS read and a
// client offer fall in the first cycle after the reset ends.
function automatic int frame_first_seq(longint unsigned origin, int frame, output int blocks);
  int unsigned seq = 0;
  int          slots;
  slots = slots_of(arg_prof);
  blocks = 0;
  for (int f = 0; f <= frame; f++) begin
    longint start;
    int     ready = 0;
    start = longint'(origin) + longint'(f) * WORDS_PER_FRAME - TX_MAP_LEAD;
    while (seq + ready < source.take_cycle.size() && longint'(source.take_cycle[seq+ready]) < start)
      ready++;
    blocks = ready < slots ? ready : slots;
    if (f < frame) seq += blocks;
  end
  return int'(seq);
endfunction

task automatic test_tx_reset_last_frame();
  int              offset = 2;
  longint unsigned origin;
  longint unsigned boundary;
  int              last_whole;
  int              first_seq, blocks;
  int              left_of_h = 0;
  int              missing_before = 0;
  int unsigned     lost_before;
  void'($value$plusargs("offset=%d", offset));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  // The restart after the reset moves tx_first_word, so frames are counted
  // from the origin of the chain that the reset ends
  origin = tx_first_word;
  boundary = frame_start_after(origin, cycle + 2 * WORDS_PER_FRAME);
  last_whole = int'((boundary - origin) / WORDS_PER_FRAME) - 1;
  wait_for_cycle(boundary + longint'(offset) - 4);
  lost_before = sb.lost_allowed;
  tx_reset_pulse(1, $sformatf("after frame %0d under memory %0d", last_whole,
                              memory_of(arg_prof)));
  settle_traffic();
  wait_frames(8);
  drain();

  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();

  // Frame H = L + 1
  first_seq = frame_first_seq(origin, last_whole + 1, blocks);
  for (int b = 0; b < blocks; b++) if (sb.out_cycle.exists(first_seq + b)) left_of_h++;
  $display("reset: frame H (%0d) has blocks %0d to %0d, %0d of them left", last_whole + 1,
           first_seq, first_seq + blocks - 1, left_of_h);
  if (N_PROC == 12 && Z == 40 && left_of_h != 0)
    fail($sformatf("%0d blocks of frame H left after the TX reset, none may", left_of_h));
  if (N_PROC == 12 && Z > 40 && (left_of_h > 1 || (left_of_h == 1 &&
                                                   !sb.out_cycle.exists(first_seq))))
    fail("a block of frame H other than block 0 left after the TX reset");

  // Frame L and the frames before it, from the first delivered block on
  first_seq = frame_first_seq(origin, last_whole + 1, blocks);
  for (int seq = int'(sb.startup_lost); seq < first_seq; seq++)
    if (sb.sent.exists(seq) && !sb.out_cycle.exists(seq))
      missing_before++;
  $display("reset: blocks %0d to %0d lie in frames up to L (%0d)", sb.startup_lost,
           first_seq - 1, last_whole);
  if (missing_before != 0)
    fail($sformatf("%0d blocks of frame L and the frames before it did not leave",
                   missing_before));
  $display("reset: %0d blocks lost in the TX reset window after frame %0d",
           sb.lost_allowed - lost_before, last_whole);
endtask

// ============================================================================
// prof_memory
// ============================================================================
// The memory field reads back as written and is 2 after reset. Loads of
// memory-3 profiles are legal, and each cause of the memory rule is taken
// alone and against the causes ranked before and after it.
task automatic expect_cause(int expected, string what);
  int cause;
  int model_cause;
  logic [31:0] data;
  model_cause = scw_dpi_prof_cause(PROF_WORK, Z);
  if (model_cause != expected)
    fail($sformatf("model gives cause %0d for %s, the specification %0d", model_cause, what,
                   expected));
  apb.write_ok(REG_ERR, 32'(1 << ERR_PROF_ILLEGAL));
  apb.scw_prof_load(1, PROF_WORK, cause);
  if (cause != model_cause)
    fail($sformatf("load of %s gives cause %0d, model %0d", what, cause, model_cause));
  apb.read_ok(REG_PROF_STATUS, data);
  if (data[PST_VALID+1] != (model_cause == 0))
    fail($sformatf("slot 1 valid bit %0d after the load of %s", data[PST_VALID+1], what));
  apb.read_ok(REG_ERR, data);
  if (data[ERR_PROF_ILLEGAL] != (model_cause != 0))
    fail($sformatf("ERR.PROF_ILLEGAL %0d after the load of %s", data[ERR_PROF_ILLEGAL], what));
  apb.read_ok(apb.slot_base(1) + SLOT_MEMORY, data);
  if (data !== 32'(scw_dpi_prof_memory(PROF_WORK)))
    fail($sformatf("MEMORY reads 0x%08h after the load of %s", data, what));
  $display("prof: %s gives cause %0d", what, cause);
endtask

function automatic int column_degree(int id, int c);
  int degree = 0;
  for (int m = 0; m < NUM_MATS; m++)
    for (int j = 0; j < MAX_ROWS; j++) begin
      int nz, shift;
      scw_dpi_prof_get(id, m, j, c, nz, shift);
      if (nz != 0) degree++;
    end
  return degree;
endfunction

function automatic int edge_count(int id);
  int count = 0;
  for (int c = 0; c < NUM_COLS; c++) count += column_degree(id, c);
  return count;
endfunction

// Sets a B3 entry in the first row with none in a column of the given
// degree, returning 0 when no such column exists
function automatic bit add_b3_entry(int id, int degree);
  for (int c = 0; c < NUM_COLS; c++) begin
    if (column_degree(id, c) != degree) continue;
    for (int j = 0; j < scw_dpi_prof_rows(id); j++) begin
      int nz, shift;
      scw_dpi_prof_get(id, MAX_MEMORY, j, c, nz, shift);
      if (nz == 0) begin
        scw_dpi_prof_set(id, MAX_MEMORY, j, c, 1, (c + j) % Z);
        return 1;
      end
    end
  end
  return 0;
endfunction

task automatic test_prof_memory();
  logic [31:0] data;
  int          values[5] = '{3, 0, 1, 2, 3};

  setup_models(-1.0, PROF_5_6_M3);
  reset_block();

  // Field after reset and as written
  for (int slot = 0; slot < 2; slot++) begin
    apb.read_ok(apb.slot_base(slot) + SLOT_MEMORY, data);
    if (data !== 32'(MIN_MEMORY))
      fail($sformatf("slot %0d MEMORY after reset reads 0x%08h", slot, data));
    foreach (values[i]) begin
      apb.write_ok(apb.slot_base(slot) + SLOT_MEMORY, 32'(values[i]));
      apb.read_ok(apb.slot_base(slot) + SLOT_MEMORY, data);
      if (data !== 32'(values[i]))
        fail($sformatf("slot %0d MEMORY written %0d reads 0x%08h", slot, values[i], data));
    end
  end

  // Legal memory-3 loads, B3 entries included
  load_slot(0, PROF_5_6_M3);
  load_slot(1, PROF_7_8_M3);
  apb.read_ok(apb.slot_base(0) + SLOT_MEMORY, data);
  if (data !== 32'(MAX_MEMORY)) fail($sformatf("slot 0 MEMORY reads 0x%08h after its load", data));
  begin
    bit found = 0;
    for (int j = 0; j < MAX_ROWS; j++)
      for (int c = 0; c < NUM_COLS; c++)
        if (tb_prof_entry(PROF_5_6_M3, MAX_MEMORY, j, c) != 0) found = 1;
    if (!found) fail("the memory-3 reference profile has no B3 entry");
  end

  // Memory field 0 and 1
  for (int memory = 0; memory < MIN_MEMORY; memory++) begin
    void'(scw_dpi_prof_reference(PROF_WORK, RATE_5_6_M3, Z));
    scw_dpi_prof_set_memory(PROF_WORK, memory);
    expect_cause(CAUSE_MEMORY, $sformatf("memory %0d", memory));
  end

  // Memory 2 with B3 entries: the memory-3 reference relabelled, and a
  // memory-2 reference with one B3 entry in a column of degree 3
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_7_8_M3, Z));
  scw_dpi_prof_set_memory(PROF_WORK, MIN_MEMORY);
  expect_cause(CAUSE_MEMORY, "memory 2 with the B3 entries of a memory-3 profile");
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_5_6, Z));
  if (add_b3_entry(PROF_WORK, 3)) expect_cause(CAUSE_MEMORY, "memory 2 with one B3 entry");
  else fail("the rate 5/6 reference has no column of degree 3");

  // Order: ROWS before MEMORY, MEMORY before DEGREE
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_5_6_M3, Z));
  scw_dpi_prof_clear(PROF_WORK, 5);
  scw_dpi_prof_set_memory(PROF_WORK, 1);
  expect_cause(CAUSE_ROWS, "rows 5 and memory 1");
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_5_6, Z));
  if (add_b3_entry(PROF_WORK, MAX_COL_EDGES))
    expect_cause(CAUSE_MEMORY, "memory 2 with a B3 entry that gives a column degree 5");
  else fail("the rate 5/6 reference has no column of degree 4");

  // Memory 3 with each later cause
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_5_6_M3, Z));
  for (int m = 0, removed = 0; m < NUM_MATS; m++)
    for (int j = 0; j < MAX_ROWS; j++) begin
      int nz, shift;
      scw_dpi_prof_get(PROF_WORK, m, j, 0, nz, shift);
      if (nz != 0 && removed < 2) begin
        scw_dpi_prof_set(PROF_WORK, m, j, 0, 0, 0);
        removed++;
      end
    end
  expect_cause(CAUSE_DEGREE, "memory 3 with column 0 of degree 2 or less");

  void'(scw_dpi_prof_reference(PROF_WORK, RATE_5_6_M3, Z));
  for (int added = 0; added < NUM_COLS && edge_count(PROF_WORK) <= MAX_EDGES; added++)
    if (!add_b3_entry(PROF_WORK, 3)) break;
  if (edge_count(PROF_WORK) > MAX_EDGES)
    expect_cause(CAUSE_EDGES, $sformatf("memory 3 with %0d entries", edge_count(PROF_WORK)));
  else
    $display("prof: EDGES case under memory 3 not built, %0d entries at most with degree 4",
             edge_count(PROF_WORK));

  // Rate 7/8, whose 78 entries leave room for the extra one
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_7_8_M3, Z));
  scw_dpi_prof_set(PROF_WORK, 0, 0, NUM_COLS - 1, 1, 0);
  expect_cause(CAUSE_PARITY, "memory 3 with an extra B0 parity entry");

  void'(scw_dpi_prof_reference(PROF_WORK, RATE_5_6_M3, Z));
  for (int j = 0, done = 0; j < MAX_ROWS && !done; j++)
    for (int c = 0; c < NUM_COLS && !done; c++) begin
      int nz, shift;
      scw_dpi_prof_get(PROF_WORK, MAX_MEMORY, j, c, nz, shift);
      if (nz != 0) begin
        scw_dpi_prof_set(PROF_WORK, MAX_MEMORY, j, c, 1, Z);
        done = 1;
      end
    end
  expect_cause(CAUSE_SHIFT, "memory 3 with a B3 shift of Z");

  // A refused load leaves the slot invalid, and a legal one restores it
  load_slot(1, PROF_7_8_M3);
  check_scoreboard(arg_prof);
endtask

// ============================================================================
// slot_in_use_m3
// ============================================================================
// Slot 0 holds a memory-3 profile in traffic. Writes to its memory field and
// to a B3 entry, and a load command, are refused while both paths hold it,
// and again after a switch while only the receive path holds it. Once both
// have released it, it is reloaded.
task automatic try_slot_writes(int slot, string what);
  logic [31:0] data;
  bit          err;
  apb.write_ok(REG_ERR, 32'(1 << ERR_SLOT_IN_USE));
  apb.apb_write(apb.slot_base(slot) + SLOT_MEMORY, 32'(MIN_MEMORY), err);
  if (!err) fail($sformatf("MEMORY write to slot %0d accepted %s", slot, what));
  apb.apb_write(apb.entry_addr(slot, MAX_MEMORY, 0, 0), 32'h0001_0000, err);
  if (!err) fail($sformatf("B3 entry write to slot %0d accepted %s", slot, what));
  apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | slot), err);
  if (!err) fail($sformatf("load of slot %0d accepted %s", slot, what));
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_SLOT_IN_USE]) fail($sformatf("ERR.SLOT_IN_USE not set %s", what));
  apb.read_ok(REG_PROF_STATUS, data);
  if (!data[PST_VALID+slot])
    fail($sformatf("refused writes cleared slot %0d valid %s", slot, what));
  apb.read_ok(apb.slot_base(slot) + SLOT_MEMORY, data);
  if (data !== 32'(memory_of(slot_id[slot])))
    fail($sformatf("slot %0d MEMORY changed to 0x%08h by refused writes", slot, data));
endtask

task automatic test_slot_in_use_m3();
  logic [31:0] data;
  int          target;
  int          polls = 0;

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  read_status(data);
  if (data[ST_TX_IN_USE+:2] != 2'b01 || data[ST_RX_IN_USE+:2] != 2'b01)
    fail($sformatf("slot 0 not in use by both paths: STATUS 0x%08h", data));
  try_slot_writes(0, "while both paths hold it");

  // After the TX path has left slot 0 and before the receive path has
  arm_when_allowed(MIN_LEAD, target);
  do begin
    read_status(data);
    polls++;
  end while ((data[ST_TX_IN_USE] || !data[ST_RX_IN_USE]) && polls < 4000);
  if (data[ST_TX_IN_USE] || !data[ST_RX_IN_USE])
    fail($sformatf("no read with slot 0 in receive use alone: STATUS 0x%08h", data));
  else try_slot_writes(0, "while the receive path alone holds it");

  wait_slot_free(0);
  load_slot(0, other_prof(arg_prof));
  wait_frames(4);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  check_switches(1);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_memory_test(string name, output bit found);
  found = 1;
  case (name)
    "arm_lead7":           test_arm_lead7();
    "term_burst":          test_term_burst();
    "switch_r10":          test_switch_r10();
    "tx_reset_last_frame": test_tx_reset_last_frame();
    "prof_memory":         test_prof_memory();
    "slot_in_use_m3":      test_slot_in_use_m3();
    default:               found = 0;
  endcase
endtask
