// ============================================================================
// tb_arm_tests.svh : slot hold of a pending vote arm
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

task automatic run_arm_test(string name, output bit found);
  string edge_name = "held";
  found = 1;
  void'($value$plusargs("edge=%s", edge_name));
  case (name)
    "arm_hold":
    if (edge_name == "before" && arg_mode == "write") test_arm_write_before();
    else test_arm_hold();
    "arm_release": test_arm_release();
    default: found = 0;
  endcase
endtask
