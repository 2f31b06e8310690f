// ============================================================================
// tb_arm_tests.svh : vote arms, their slot hold and repeated pairs
// ============================================================================

// ============================================================================
// arm_hold
// ============================================================================
// The far end, the model's transmitter, announces a switch to slot 1, and the
// TX path of the lane stays off, so only the receive path can hold slot 1.
// The model gives the cycle of the vote that arms the switch and the cycle in
// which the arm reaches the window control. With +edge=held, slot 1 is
// written (or, with +mode=load, loaded) with setup cycles from the vote
// cycle on, every fourth cycle up to the arrival, with a STATUS read between
// each two. Every one must be refused with ERR.SLOT_IN_USE, and the switch
// must then complete with no block lost. With +edge=before, one load has its
// setup cycle in the cycle before the vote. It is accepted, and the slot is
// valid again long before the target frame enters, so the switch still
// completes with no block lost.
localparam int HOLD_LEAD = 8;
localparam int HOLD_STEP = 4;

// Vote arm made after a given count of arms, from the model
task automatic wait_model_arm(int index, output int slot, output longint vote,
                              output longint arrival);
  longint unsigned deadline;
  deadline = cycle + longint'(HOLD_LEAD + 2) * WORDS_PER_FRAME;
  slot = -1;
  vote = -1;
  arrival = -1;
  while (scw_dpi_rx_arms(rx_model) <= index && cycle < deadline) @(posedge clk);
  if (scw_dpi_rx_arm_hold(rx_model, index, slot, vote, arrival) == 0)
    fail("hold: the model made no arm for the announced switch");
endtask

task automatic test_arm_hold();
  string           edge_name = "held";
  int              slot;
  longint          vote, arrival, arm_cycle;
  logic [31:0]     data;
  logic [31:0]     entry;
  bit              load_mode;
  string           what;
  bit              err;
  int              refused = 0;
  int              tried = 0;
  void'($value$plusargs("edge=%s", edge_name));
  load_mode = arg_mode == "load";
  if (load_mode) what = "load";
  else what = "write";

  bring_up(arg_prof, arg_ebn0, arg_iters);
  entry = 32'(tb_prof_entry(partner_prof(arg_prof), 0, 0, 0));
  start_injection(arg_prof, arg_load);
  apb.ctrl_write(0, 1, 0, 0, 0);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  apb.write_ok(REG_ERR, 32'h3FF);

  generator_arm(1, HOLD_LEAD, arm_cycle);
  wait_model_arm(0, slot, vote, arrival);
  if (slot != 1) begin
    if (slot >= 0) fail($sformatf("hold: the model armed slot %0d", slot));
    return;
  end
  $display("hold: memory %0d, vote in cycle %0d, arm at the window control in cycle %0d",
           memory_of(partner_prof(arg_prof)), vote, arrival);
  if (longint'(cycle) + 4 > vote) begin
    fail($sformatf("hold: vote in cycle %0d not known ahead of cycle %0d", vote, cycle));
    return;
  end

  if (edge_name == "before") begin
    // One load with its setup cycle just before the vote
    write_at(longint'(vote), REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 1), err);
    tried++;
    if (err) fail($sformatf("hold: load with setup cycle %0d refused, vote in cycle %0d",
                            vote - 1, vote));
    read_status(data);
    if (!data[ST_RX_ARMED] || !data[ST_RX_IN_USE+1])
      fail($sformatf("hold: read with setup cycle %0d shows STATUS 0x%08h after the vote",
                     cycle - 1, data));
    apb.read_ok(REG_ERR, data);
    if (data[ERR_SLOT_IN_USE]) fail("hold: accepted load set ERR.SLOT_IN_USE");
    do apb.read_ok(REG_PROF_STATUS, data); while (data[PST_BUSY]);
    if (!data[PST_VALID+1]) fail("hold: slot 1 not valid after its load");
  end else begin
    // Writes or loads from the vote to the cycle before the arrival, with
    // STATUS reads between them, and a read two cycles before the vote
    longint setups[$];
    wait_for_cycle(longint'(vote) - 3);
    read_status(data);
    if (data[ST_RX_ARMED] || data[ST_RX_IN_USE+1])
      fail($sformatf("hold: read with setup cycle %0d shows STATUS 0x%08h before the vote",
                     cycle - 1, data));
    for (longint setup = vote; setup + HOLD_STEP < arrival; setup += HOLD_STEP)
      setups.push_back(setup);
    setups.push_back(arrival - 1);
    foreach (setups[i]) begin
      longint setup;
      setup = setups[i];
      if (load_mode) write_at(setup + 1, REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 1), err);
      else write_at(setup + 1, apb.entry_addr(1, 0, 0, 0), entry, err);
      tried++;
      if (err) refused++;
      else fail($sformatf("hold: %s with setup cycle %0d accepted, vote in cycle %0d", what,
                          setup, vote));
      read_status(data);
      if (!data[ST_RX_ARMED] || !data[ST_RX_IN_USE+1])
        fail($sformatf("hold: read with setup cycle %0d shows STATUS 0x%08h after the vote",
                       cycle - 1, data));
    end
    apb.read_ok(REG_ERR, data);
    if (!data[ERR_SLOT_IN_USE]) fail("hold: refused writes left ERR.SLOT_IN_USE clear");
    read_status(data);
    if (!data[ST_SLOT_VALID+1]) fail("hold: refused writes cleared the valid bit of slot 1");
  end
  $display("hold: %0d of %0d %s commands refused", refused, tried, what);

  // The switch completes under slot 1
  wait_frames(HOLD_LEAD + 2 * N_PROC / 3 + 4);
  read_status(data);
  if (data[ST_RX_SLOT] != 1'b1 || !data[ST_RX_RUN])
    fail($sformatf("hold: STATUS 0x%08h, receive path not running on slot 1", data));
  apb.read_ok(REG_ERR, data);
  if (data[ERR_RX_SLOT_INV] || data[ERR_UNANNOUNCED])
    fail($sformatf("hold: ERR 0x%03h after the switch", data[9:0]));

  wait_frames(arg_frames);
  line.gen_clients = 0;
  wait_frames(12);
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  if (apb.counters[CNT_RX_SWITCHES] != 1)
    fail($sformatf("hold: %0d receive switches counted, 1 made", apb.counters[CNT_RX_SWITCHES]));
  if (apb.counters[CNT_UNANNOUNCED] != 0) fail("hold: switch counted as unannounced");
endtask

// ============================================================================
// arm_hold with a slot write before the vote
// ============================================================================
// A slot write with its setup cycle in the cycle before the vote is accepted
// and leaves slot 1 invalid. Every write and load up to the target frame's
// entry must then be refused, and the target frame enters invalid. The far
// end then goes back to slot 0, and once the last slot 1 frame has entered
// a load of slot 1 must be accepted.
task automatic test_arm_write_before();
  int          slot;
  longint      vote, arrival, arm_cycle;
  logic [31:0] data;
  logic [31:0] entry;
  bit          err;
  longint      deadline;

  bring_up(arg_prof, arg_ebn0, arg_iters);
  entry = 32'(tb_prof_entry(partner_prof(arg_prof), 0, 0, 0));
  start_injection(arg_prof, arg_load);
  apb.ctrl_write(0, 1, 0, 0, 0);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  apb.write_ok(REG_ERR, 32'h3FF);
  model_errors = 0;
  void'(scw_dpi_rx_errors(rx_model));

  generator_arm(1, HOLD_LEAD, arm_cycle);
  wait_model_arm(0, slot, vote, arrival);
  if (slot != 1) begin
    if (slot >= 0) fail($sformatf("hold: the model armed slot %0d", slot));
    return;
  end
  $display("hold: memory %0d, vote in cycle %0d, arm at the window control in cycle %0d",
           memory_of(partner_prof(arg_prof)), vote, arrival);
  if (longint'(cycle) + 4 > vote) begin
    fail($sformatf("hold: vote in cycle %0d not known ahead of cycle %0d", vote, cycle));
    return;
  end
  sb.allow_gap();

  // Write in the cycle before the vote
  write_at(vote, apb.entry_addr(1, 0, 0, 0), entry, err);
  if (err) begin
    fail($sformatf("hold: slot write with setup cycle %0d refused, vote in cycle %0d", vote - 1,
                   vote));
  end else begin
    scw_dpi_rx_set_slot(rx_model, 1, partner_prof(arg_prof), 0);
  end
  read_status(data);
  if (!data[ST_RX_ARMED] || !data[ST_RX_IN_USE+1] || data[ST_SLOT_VALID+1])
    fail($sformatf("hold: read with setup cycle %0d shows STATUS 0x%08h after the write", cycle - 1,
                   data));

  // Refused up to the target frame
  write_at(vote + 4, REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 1), err);
  if (!err) fail($sformatf("hold: load with setup cycle %0d accepted after the vote", vote + 3));
  write_at(arrival + 1, apb.entry_addr(1, 0, 0, 0), entry, err);
  if (!err) fail($sformatf("hold: slot write with setup cycle %0d accepted at window entry", arrival));
  apb.read_ok(REG_PROF_STATUS, data);
  if (data[PST_VALID+1] || data[PST_BUSY])
    fail($sformatf("hold: PROF_STATUS 0x%08h, slot 1 must stay invalid and idle", data));
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_SLOT_IN_USE]) fail("hold: refused commands left ERR.SLOT_IN_USE clear");
  apb.write_ok(REG_ERR, 32'(1 << ERR_SLOT_IN_USE));

  // Target frame enters invalid
  deadline = longint'(cycle) + longint'(HOLD_LEAD + 2) * WORDS_PER_FRAME;
  do begin
    read_status(data);
    if (data[ST_RX_ARMED] && !data[ST_RX_IN_USE+1])
      fail($sformatf("hold: STATUS 0x%08h, armed slot 1 not in use", data));
  end while (data[ST_RX_ARMED] && longint'(cycle) < deadline);
  if (data[ST_RX_ARMED]) fail("hold: arm never consumed");
  wait_cycles(40);
  expect_error(ERR_RX_SLOT_INV, "a target frame under a slot written before the vote");

  // Far end back on slot 0, then slot 1 reloaded
  generator_restart(0);
  wait_frames(3);
  apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 1), err);
  if (err) fail("hold: load of slot 1 refused after the target frame entered invalid");
  do apb.read_ok(REG_PROF_STATUS, data); while (data[PST_BUSY]);
  if (!data[PST_VALID+1]) fail("hold: slot 1 not valid after its reload");
  scw_dpi_rx_set_slot(rx_model, 1, partner_prof(arg_prof), 1);

  wait_frames(arg_frames);
  read_status(data);
  if (data[ST_RX_SLOT] != 1'b0 || !data[ST_RX_RUN])
    fail($sformatf("hold: STATUS 0x%08h, receive path not running on slot 0", data));
  line.gen_clients = 0;
  wait_frames(12);
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
endtask

// ============================================================================
// arm_release
// ============================================================================
// The far end announces a switch to slot 1 with the TX path of the lane off,
// so only the vote arm can hold slot 1. With +mode=loss the line drops out
// from word 0 of the frame after the third announcing frame, which drops lock
// at the fourth missed alignment word, L = c - 5 + 288 with c the closing
// word of word 5 of position 0 of the voting frame. With +mode=reset an RX
// reset starts in the cycle after the vote. In both the arm is released
// while it still waits for window entry, and the first free cycle is L + 7
// or the second cycle of the reset. +edge=held puts a slot write in the last
// held cycle, which must be refused, and +edge=after one in the first free
// cycle, which must be accepted.
localparam int RELEASE_GAP_FRAMES   = 5;
localparam int RELEASE_RESET_CYCLES = 60;

typedef struct {
  longint      setup;
  bit          write;
  bit          err;
  logic [31:0] data;
} release_access_t;

release_access_t release_log[$];

// Generator frame that carries the first countdown
task automatic wait_countdown_frame(int lead, output longint frame);
  int              run, slot, pending, countdown, chain_frames;
  longint unsigned deadline;
  deadline = cycle + longint'(lead + 2) * WORDS_PER_FRAME;
  frame = -1;
  while (cycle < deadline) begin
    @(negedge clk);
    if (line.gen_cycle % WORDS_PER_FRAME != 0) continue;
    scw_dpi_tx_status(line.gen, line.gen_cycle - 1, run, slot, pending, countdown, chain_frames);
    if (countdown == lead) begin
      frame = line.gen_cycle / WORDS_PER_FRAME;
      return;
    end
  end
  fail("release: no frame of the far end carries the first countdown");
endtask

task automatic release_read(longint setup);
  release_access_t access;
  wait_for_cycle(setup - 1);
  read_status(access.data);
  access.setup = longint'(cycle) - 1;
  access.write = 0;
  access.err   = 0;
  if (access.setup != setup)
    fail($sformatf("release: read meant for setup cycle %0d came at %0d", setup, access.setup));
  release_log.push_back(access);
endtask

task automatic release_write(longint setup, logic [31:0] entry);
  release_access_t access;
  write_at(setup + 1, apb.entry_addr(1, 0, 0, 0), entry, access.err);
  access.setup = setup;
  access.write = 1;
  access.data  = '0;
  release_log.push_back(access);
endtask

task automatic test_arm_release();
  string       edge_name = "after";
  bit          reset_mode;
  int          slot;
  longint      vote, arrival, arm_cycle, first_frame, free, closing;
  logic [31:0] data;
  logic [31:0] entry;
  bit          err;
  bit          refused = 0;
  void'($value$plusargs("edge=%s", edge_name));
  reset_mode = arg_mode == "reset";
  release_log.delete();

  bring_up(arg_prof, arg_ebn0, arg_iters);
  entry = 32'(tb_prof_entry(partner_prof(arg_prof), 0, 0, 0));
  start_injection(arg_prof, arg_load);
  apb.ctrl_write(0, 1, 0, 0, 0);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  apb.write_ok(REG_ERR, 32'h3FF);

  // Switch of the far end, and the gap after the third announcing frame
  generator_arm(1, HOLD_LEAD, arm_cycle);
  wait_countdown_frame(HOLD_LEAD, first_frame);
  if (first_frame < 0) return;
  sb.allow_gap();
  if (!reset_mode) begin
    line.burst_kind  = BURST_GAP;
    line.burst_words = RELEASE_GAP_FRAMES * WORDS_PER_FRAME;
    line.burst_tag   = (first_frame + 3) * WORDS_PER_FRAME;
  end

  wait_model_arm(0, slot, vote, arrival);
  if (slot != 1) begin
    if (slot >= 0) fail($sformatf("release: the model armed slot %0d", slot));
    return;
  end
  closing = vote - longint'(18 * N_PROC + 72);
  free = reset_mode ? vote + 2 : closing - 5 + 4 * WORDS_PER_FRAME + 7;
  $display("release: %s, memory %0d, vote in cycle %0d, arrival %0d, first free cycle %0d",
           arg_mode, memory_of(partner_prof(arg_prof)), vote, arrival, free);
  if (free <= vote || free > arrival) begin
    fail($sformatf("release: first free cycle %0d not between the vote and the arrival", free));
    return;
  end
  if (longint'(cycle) + 4 > free - 5) begin
    fail($sformatf("release: vote in cycle %0d not known ahead of cycle %0d", vote, cycle));
    return;
  end

  // Accesses around the release
  release_read(free - 5);
  if (reset_mode) begin
    write_at(free - 2, REG_CTRL, 32'((1 << CTRL_RX_EN) | (1 << CTRL_RX_SRST)) | apb.ctrl_keep, err);
    if (err) fail("release: CTRL write setting RX_SRST refused");
  end else if (edge_name == "held") begin
    release_read(free - 3);
  end else begin
    release_read(free - 2);
  end
  if (edge_name == "held") begin
    release_write(free - 1, entry);
    release_read(free + 1);
    release_write(free + 3, entry);
  end else begin
    release_write(free, entry);
    release_read(free + 2);
  end

  // Slot 1 written with its own value, and loaded again
  scw_dpi_rx_set_slot(rx_model, 1, partner_prof(arg_prof), 0);
  apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 1), err);
  if (err) fail("release: load of slot 1 refused after the release");
  do apb.read_ok(REG_PROF_STATUS, data); while (data[PST_BUSY]);
  if (!data[PST_VALID+1]) fail("release: slot 1 not valid after its reload");
  scw_dpi_rx_set_slot(rx_model, 1, partner_prof(arg_prof), 1);
  apb.read_ok(REG_ERR, data);
  if (data[ERR_SLOT_IN_USE] != (edge_name == "held"))
    fail($sformatf("release: ERR 0x%03h after the writes around the release", data[9:0]));

  if (reset_mode) begin
    wait_cycles(RELEASE_RESET_CYCLES);
    apb.ctrl_write(0, 1, 0, 0, 0);
  end

  // Judged by the model once it is past the release. Only the arm can hold
  // slot 1 here, so RX_IN_USE[1] must follow RX_ARMED.
  wait_cycles(2 * WORDS_PER_FRAME);
  foreach (release_log[i]) begin
    int defined;
    bit held;
    held = scw_dpi_rx_armed(rx_model, release_log[i].setup, WINDOW_ENTRY_DELAY, defined) != 0;
    if (held != (release_log[i].setup >= vote && release_log[i].setup < free))
      fail($sformatf("release: the model %0s the arm at setup cycle %0d, first free cycle %0d",
                     held ? "holds" : "does not hold", release_log[i].setup, free));
    if (release_log[i].write) begin
      if (release_log[i].err) refused = 1;
      if (release_log[i].err != held)
        fail($sformatf("release: slot write with setup cycle %0d %0s, model arm %0d",
                       release_log[i].setup, release_log[i].err ? "refused" : "accepted", held));
    end else if (release_log[i].data[ST_RX_IN_USE+1] !== held ||
                 release_log[i].data[ST_RX_ARMED] !== held) begin
      fail($sformatf("release: read with setup cycle %0d shows STATUS 0x%08h, model arm %0d",
                     release_log[i].setup, release_log[i].data, held));
    end
  end
  $display("release: %0d accesses judged, a write %0s", release_log.size(),
           refused ? "refused in the hold" : "accepted in the first free cycle");

  // Relock on the new chain under slot 1
  wait_status(ST_RX_LOCK, 1, RELEASE_GAP_FRAMES + 10);
  wait_frames(HOLD_LEAD + 2 * N_PROC / 3 + 4);
  read_status(data);
  if (data[ST_RX_SLOT] != 1'b1 || !data[ST_RX_RUN])
    fail($sformatf("release: STATUS 0x%08h, receive path not running on slot 1", data));

  wait_frames(arg_frames);
  line.gen_clients = 0;
  wait_frames(12);
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
endtask

// ============================================================================
// arm_repeat
// ============================================================================
// A switch to slot 1 with lead 8 is voted and armed, and a TX reset then
// cancels it. Grid frame g starts in cycle T6 + 72 g, T6 being the start of
// the frame with countdown 6. The reset starts in the cycle in which word 0
// of grid frame 1 would leave, T6 + 120, and ends so that the restarted
// chain starts with grid frame 3, so the receiver misses two AW checks and
// keeps lock. Grid frame 6, the old target, enters under slot 0 with its AW
// hit and consumes the arm. A second arm of slot 1 with lead 8, set up on
// the start of grid frame 29 (CHAIN_FRAMES 27), names grid frame 38, whose
// frame index equals that of the old target modulo 16. With
// +target_aw=miss the AW of grid frame 38 has 11 of its 64 LLRs negated, so
// its check misses. With +aw_magnitude=N those LLRs instead take magnitude N
// and the wrong sign. The negated ones are beyond what 3 iterations of the
// rate 7/8 profiles correct, also in mid-chain with no switch, so the
// reduced build runs the miss with wrong signs of magnitude 1 as well. A frame is 72 words of one cycle at every Z, so the
// cycle offsets are the same in every build.
//
// The second arm must show in RX_ARMED from its vote cycle on, grid frame 38
// must enter under slot 1, and no block framed from grid frame 7, the fifth
// restarted frame, to grid frame 40 may be lost or marked. UNANNOUNCED and
// ERR.UNANNOUNCED must stay clear. UNCORR_POS must not move from well after
// the restart to the end of the run, which is how an unterminated frame
// before the target would show at the ports.
localparam int REPEAT_LLR          = 10;
localparam int REPEAT_NEGATED      = 11;
localparam int REPEAT_RESTART      = 3;
localparam int REPEAT_FIRST_TARGET = 6;
localparam int REPEAT_SECOND_ARM   = 29;
localparam int REPEAT_TARGET       = REPEAT_SECOND_ARM + 1 + MIN_LEAD;
localparam int REPEAT_SPAN_FIRST   = REPEAT_RESTART + 4;
localparam int REPEAT_SPAN_LAST    = REPEAT_TARGET + 2;
localparam int REPEAT_COUNT_FRAME  = 20;

// Reads are judged from this many cycles either side of a window entry, so
// that each range sees one frame only
localparam int REPEAT_NEAR = 12;
localparam int REPEAT_FAR  = 60;

typedef struct {
  longint      setup;
  logic [31:0] value;
} repeat_read_t;

repeat_read_t repeat_reads[$];

function automatic longint repeat_start(longint t6, int grid);
  return t6 + longint'(grid) * WORDS_PER_FRAME;
endfunction

// Closing word at the receiver of aligned word w of grid frame g
function automatic longint repeat_closing(longint t6, int grid, int word);
  return repeat_start(t6, grid) + TX_MAP_LEAD + word + probe_line_latency + 1;
endfunction

function automatic longint repeat_entry(longint t6, int grid);
  return repeat_closing(t6, grid, 0) + WINDOW_ENTRY_DELAY;
endfunction

// Vote cycle of the switch whose third announcement grid frame g carries
function automatic longint repeat_vote(longint t6, int grid);
  return repeat_closing(t6, grid, NUM_PHASES - 1) + 18 * N_PROC + 72;
endfunction

// STATUS reads back to back while a write can still follow at cycle stop_at
task automatic repeat_poll(longint stop_at);
  while (longint'(cycle) + 4 <= stop_at) begin
    repeat_read_t entry;
    read_status(entry.value);
    entry.setup = longint'(cycle) - 1;
    repeat_reads.push_back(entry);
  end
endtask

// Every read with its setup from first to last shows the value
task automatic repeat_expect(longint first, longint last, int bit_index, bit value, string what);
  int total = 0;
  int differ = 0;
  foreach (repeat_reads[i]) begin
    if (repeat_reads[i].setup < first || repeat_reads[i].setup > last) continue;
    total++;
    if (repeat_reads[i].value[bit_index] !== value) differ++;
  end
  if (total == 0)
    fail($sformatf("repeat: no STATUS read from setup cycle %0d to %0d for %s", first, last,
                   what));
  else if (differ != 0)
    fail($sformatf("repeat: %0d of %0d STATUS reads from setup cycle %0d to %0d show %s %0d",
                   differ, total, first, last, what, !value));
endtask

// Setup cycle of the first read from first to last that shows RX_ARMED, or -1
function automatic longint repeat_rise(longint first, longint last);
  foreach (repeat_reads[i])
    if (repeat_reads[i].setup >= first && repeat_reads[i].setup <= last &&
        repeat_reads[i].value[ST_RX_ARMED] === 1'b1)
      return repeat_reads[i].setup;
  return -1;
endfunction

task automatic test_arm_repeat();
  string           target_aw = "hit";
  bit              miss;
  int              aw_magnitude = 0;
  int              target;
  int              first_frame;
  int unsigned     first_seq = 0;
  int              span_blocks = 0;
  int              lost = 0;
  int              marked = 0;
  longint          t6, restart, entry, vote, rise, second_setup;
  longint unsigned accepted_at;
  logic [31:0]     data;
  logic [31:0]     counts_before[NUM_CNT_WORDS];
  logic [31:0]     counts_middle[NUM_CNT_WORDS];
  bit              err;
  bit              intact[int unsigned];
  bit              marked_seq[int unsigned];
  void'($value$plusargs("target_aw=%s", target_aw));
  void'($value$plusargs("aw_magnitude=%d", aw_magnitude));
  miss = target_aw == "miss";
  if (!miss && target_aw != "hit") begin
    fail($sformatf("repeat: +target_aw=%s, hit or miss wanted", target_aw));
    return;
  end
  repeat_reads.delete();

  // Clean loopback at full client rate
  bring_up(arg_prof, -1.0, arg_iters);
  line.noiseless   = 1;
  line.clean_level = REPEAT_LLR;
  record_tags      = 1;
  start_loopback(arg_prof, 0);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  probe_measure_line();

  // First switch
  arm_when_allowed(MIN_LEAD, target);
  accepted_at = cycle;
  if (target != 1) begin
    fail($sformatf("repeat: first switch to slot %0d, slot 1 wanted", target));
    return;
  end
  first_frame = frame_taking_arm(accepted_at);
  t6 = longint'(tx_first_word) - TX_MAP_LEAD + longint'(first_frame + 2) * WORDS_PER_FRAME;
  restart = repeat_start(t6, REPEAT_RESTART);
  $display("repeat: memory %0d, AW of the target %0s, T6 in cycle %0d, line latency %0d",
           memory_of(arg_prof), miss ? "missed" : "hit", t6, probe_line_latency);
  apb.scw_status();
  counts_before = apb.counters;

  // TX reset from T6 + 120 to the restart on grid frame 3
  sb.allow_gap();
  write_at(repeat_start(t6, 1) + TX_MAP_LEAD - 1, REG_CTRL, ctrl_value(1, 1, 0, 1, 0), err);
  if (err) fail("repeat: CTRL write setting TX_SRST refused");
  repeat_poll(restart - 1);
  write_at(restart - 1, REG_CTRL, ctrl_value(1, 1, 0, 0, 0), err);
  if (err) fail("repeat: CTRL write clearing TX_SRST refused");

  // The first arm rises and is consumed by grid frame 6 under slot 0
  entry = repeat_entry(t6, REPEAT_FIRST_TARGET);
  vote  = repeat_vote(t6, 0);
  repeat_poll(entry + REPEAT_FAR + 4);
  if (tx_first_word != restart + TX_MAP_LEAD)
    fail($sformatf("repeat: restarted chain sends word 0 in cycle %0d, %0d on the old grid",
                   tx_first_word, restart + TX_MAP_LEAD));
  probe_origin = tx_first_word;
  rise = repeat_rise(t6, entry);
  $display("repeat: first vote in cycle %0d, first RX_ARMED read at setup %0d, entry %0d", vote,
           rise, entry);
  if (rise < 0) fail("repeat: the first switch never showed in RX_ARMED");
  else if (rise < vote)
    fail($sformatf("repeat: first arm in a read at setup cycle %0d, vote cycle %0d", rise, vote));
  repeat_expect(entry + REPEAT_NEAR, entry + REPEAT_FAR, ST_RX_ARMED, 0,
                "RX_ARMED after the first target");
  repeat_expect(entry + REPEAT_NEAR, entry + REPEAT_FAR, ST_RX_SLOT, 0,
                "RX_SLOT after the first target");
  repeat_expect(t6, entry + REPEAT_FAR, ST_RX_LOCK, 1, "RX_LOCK across the TX reset");

  // Counters well after the restart
  wait_for_cycle(repeat_start(t6, REPEAT_COUNT_FRAME));
  apb.scw_status();
  counts_middle = apb.counters;
  if (counts_middle[CNT_LOCK_LOSS] != counts_before[CNT_LOCK_LOSS])
    fail("repeat: lock lost on the TX reset");
  if (counts_middle[CNT_AW_MISS] - counts_before[CNT_AW_MISS] != 2)
    fail($sformatf("repeat: %0d AW checks missed across the TX reset, 2 expected",
                   counts_middle[CNT_AW_MISS] - counts_before[CNT_AW_MISS]));
  if (counts_middle[CNT_RX_SWITCHES] != counts_before[CNT_RX_SWITCHES] ||
      counts_middle[CNT_UNANNOUNCED] != 0)
    fail($sformatf("repeat: RX_SWITCHES %0d to %0d and UNANNOUNCED %0d before the second switch",
                   counts_before[CNT_RX_SWITCHES], counts_middle[CNT_RX_SWITCHES],
                   counts_middle[CNT_UNANNOUNCED]));
  apb.read_ok(REG_ERR, data);
  if (data[ERR_UNANNOUNCED]) fail("repeat: ERR.UNANNOUNCED set before the second switch");
  apb.write_ok(REG_ERR, 32'h3FF);
  if (miss)
    line.add_erasure(repeat_start(t6, REPEAT_TARGET) + TX_MAP_LEAD, 1, REPEAT_NEGATED, 0, 1,
                     aw_magnitude);

  // Second switch to the same slot and frame index
  second_setup = repeat_start(t6, REPEAT_SECOND_ARM);
  write_at(second_setup + 1, REG_ARM, 32'((MIN_LEAD << ARM_LEAD_LSB) | 1), err);
  if (err) fail($sformatf("repeat: second arm with setup cycle %0d refused", second_setup));
  entry = repeat_entry(t6, REPEAT_TARGET);
  vote  = repeat_vote(t6, REPEAT_TARGET - 6);
  repeat_poll(entry + REPEAT_FAR + 4);
  rise = repeat_rise(second_setup, entry);
  $display("repeat: second vote in cycle %0d, first RX_ARMED read at setup %0d, entry %0d", vote,
           rise, entry);
  if (rise < 0) fail("repeat: the second switch never showed in RX_ARMED");
  else if (rise < vote)
    fail($sformatf("repeat: second arm in a read at setup cycle %0d, vote cycle %0d", rise, vote));
  repeat_expect(entry - REPEAT_FAR, entry - REPEAT_NEAR, ST_RX_SLOT, 0,
                "RX_SLOT before the target");
  repeat_expect(entry + REPEAT_NEAR, entry + REPEAT_FAR, ST_RX_SLOT, 1, "RX_SLOT after the target");
  repeat_expect(entry + REPEAT_NEAR, entry + REPEAT_FAR, ST_RX_ARMED, 0,
                "RX_ARMED after the target");

  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  probe_check_port_counts();
  check_switches(1);
  apb.read_ok(REG_ERR, data);
  if (data[ERR_UNANNOUNCED]) fail("repeat: ERR.UNANNOUNCED set by the second switch");
  if (apb.counters[CNT_UNCORR_POS] != counts_middle[CNT_UNCORR_POS])
    fail($sformatf("repeat: UNCORR_POS moved from %0d to %0d over the second switch",
                   counts_middle[CNT_UNCORR_POS], apb.counters[CNT_UNCORR_POS]));
  if (apb.counters[CNT_LOCK_LOSS] != counts_before[CNT_LOCK_LOSS]) fail("repeat: lock lost");
  if (apb.counters[CNT_AW_MISS] - counts_middle[CNT_AW_MISS] != 32'(miss))
    fail($sformatf("repeat: %0d AW checks missed after the restart, %0d expected",
                   apb.counters[CNT_AW_MISS] - counts_middle[CNT_AW_MISS], miss));

  // Blocks of grid frames 7 to 40, restarted frames 4 to 37
  foreach (source.take_cycle[i])
    if (longint'(source.take_cycle[i]) < restart) first_seq = 32'(i) + 1;
  foreach (sink.log[i]) begin
    int unsigned seq;
    if (!block_seq(sink.log[i].data, seq) || !sb.sent.exists(seq) ||
        sb.sent[seq] != sink.log[i].data)
      continue;
    if (sink.log[i].tuser) marked_seq[seq] = 1;
    else intact[seq] = 1;
  end
  for (int frame = REPEAT_SPAN_FIRST; frame <= REPEAT_SPAN_LAST; frame++) begin
    int unsigned seq;
    int          blocks;
    seq = probe_frame_seq(frame - REPEAT_RESTART, REPEAT_TARGET - REPEAT_RESTART - 1, blocks,
                          first_seq);
    for (int b = 0; b < blocks; b++) begin
      span_blocks++;
      if (marked_seq.exists(seq + b)) marked++;
      else if (!intact.exists(seq + b)) lost++;
    end
  end
  $display("repeat: %0d blocks framed in grid frames %0d to %0d, %0d lost, %0d marked",
           span_blocks, REPEAT_SPAN_FIRST, REPEAT_SPAN_LAST, lost, marked);
  if (span_blocks < (REPEAT_SPAN_LAST - REPEAT_SPAN_FIRST) * slots_of(arg_prof))
    fail($sformatf("repeat: only %0d blocks framed in the judged frames", span_blocks));
  if (lost != 0 || marked != 0)
    fail($sformatf("repeat: %0d blocks lost and %0d marked around the second switch", lost,
                   marked));
  $display("repeat: RX_SWITCHES %0d, UNANNOUNCED %0d, AW_MISS %0d, UNCORR_POS %0d, LOCK_LOSS %0d",
           apb.counters[CNT_RX_SWITCHES], apb.counters[CNT_UNANNOUNCED],
           apb.counters[CNT_AW_MISS], apb.counters[CNT_UNCORR_POS], apb.counters[CNT_LOCK_LOSS]);
endtask

task automatic run_arm_test(string name, output bit found);
  string edge_name = "held";
  found = 1;
  void'($value$plusargs("edge=%s", edge_name));
  case (name)
    "arm_hold":
    if (edge_name == "before" && arg_mode == "write") test_arm_write_before();
    else test_arm_hold();
    "arm_release": test_arm_release();
    "arm_repeat": test_arm_repeat();
    default: found = 0;
  endcase
endtask
