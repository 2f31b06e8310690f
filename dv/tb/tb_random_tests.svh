// ============================================================================
// tb_random_tests.svh : seeded random operations under traffic
// ============================================================================

// ============================================================================
// Random source
// ============================================================================
// A test-owned xorshift keeps every draw a function of the seed alone, so a
// failing run is repeated from its test list line.
longint unsigned random_state = 64'h2545_F491_4F6C_DD1D;

function automatic int unsigned random_below(int unsigned limit);
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  if (limit == 0) return 0;
  return int'(random_state % longint'(limit));
endfunction

function automatic int random_range(int low, int high);
  return low + int'(random_below(32'(high - low + 1)));
endfunction

function automatic bit random_chance(int unsigned percent);
  return random_below(100) < percent;
endfunction

// ============================================================================
// Operation mix
// ============================================================================
typedef enum int {
  OP_SWITCH,
  OP_DEC,
  OP_CLIENT,
  OP_NOISE,
  OP_READ,
  OP_LOSS,
  OP_RX_RESET,
  OP_TX_RESET,
  OP_RELOAD,
  OP_WAIT,
  OP_COUNT
} random_op_t;

int    op_weight[OP_COUNT];
int    op_done  [OP_COUNT];
string op_name  [OP_COUNT] = '{
    "switch",
    "dec",
    "client",
    "noise",
    "read",
    "loss",
    "rx_reset",
    "tx_reset",
    "reload",
    "wait"
};

task automatic read_weights();
  op_weight = '{4, 3, 2, 2, 4, 1, 1, 1, 1, 2};
  void'($value$plusargs("w_switch=%d", op_weight[OP_SWITCH]));
  void'($value$plusargs("w_dec=%d", op_weight[OP_DEC]));
  void'($value$plusargs("w_client=%d", op_weight[OP_CLIENT]));
  void'($value$plusargs("w_noise=%d", op_weight[OP_NOISE]));
  void'($value$plusargs("w_read=%d", op_weight[OP_READ]));
  void'($value$plusargs("w_loss=%d", op_weight[OP_LOSS]));
  void'($value$plusargs("w_rx_reset=%d", op_weight[OP_RX_RESET]));
  void'($value$plusargs("w_tx_reset=%d", op_weight[OP_TX_RESET]));
  void'($value$plusargs("w_reload=%d", op_weight[OP_RELOAD]));
  void'($value$plusargs("w_wait=%d", op_weight[OP_WAIT]));
  foreach (op_done[i]) op_done[i] = 0;
endtask

function automatic random_op_t draw_op();
  int total = 0;
  int pick;
  foreach (op_weight[i]) total += op_weight[i];
  pick = int'(random_below(32'(total)));
  foreach (op_weight[i]) begin
    if (pick < op_weight[i]) return random_op_t'(i);
    pick -= op_weight[i];
  end
  return OP_WAIT;
endfunction

// ============================================================================
// Run state
// ============================================================================
// Profile ids 5 to 8 hold the shift variants that a reload may write. With
// +m3=1 the variants and reloads take memory-3 profiles too.
localparam int PROF_VARIANT = PROF_WORK + 1;
localparam int NUM_VARIANTS = 4;

int              random_m3 = 0;

int              slot_prof          [2];
int              restart_latency = -1;
real             random_ebn0_low = 6.0;
int              iters_low = 2;
int              random_stop = 0;
status_read_t    random_status_reads[$];
int unsigned     arms_tried = 0;
int unsigned     tx_resets_aligned = 0;

// Shift variants of both reference profiles. Every nonzero entry keeps its
// place and gets a new shift below Z, so each variant is legal.
task automatic make_variants();
  for (int n = 0; n < NUM_VARIANTS; n++) begin
    int id = PROF_VARIANT + n;
    void'(scw_dpi_prof_reference(id, random_m3 != 0 ? n % 4 : n % 2, Z));
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        for (int c = 0; c < NUM_COLS; c++) begin
          int nz, shift;
          scw_dpi_prof_get(id, m, j, c, nz, shift);
          if (nz != 0) scw_dpi_prof_set(id, m, j, c, 1, random_below(Z));
        end
      end
    end
    if (scw_dpi_prof_cause(id, Z) != 0) fail($sformatf("variant profile %0d is not legal", id));
  end
endtask

task automatic ctrl_now(bit tx_srst, bit rx_srst);
  apb.ctrl_write(ctrl_q[CTRL_TX_EN], 1, int'(ctrl_q[CTRL_TX_SLOT]), tx_srst, rx_srst);
endtask

// ============================================================================
// Operations
// ============================================================================
// Profile switch with a random lead, waiting for the chain limit of the
// active slot's memory most of the time. The model judges every arm, also
// those drawn to be refused.
task automatic random_switch();
  logic [31:0] data;
  int          lead;
  int          limit;
  int          target;
  bit          err;
  longint unsigned deadline;

  read_status(data);
  lead = random_range(MIN_LEAD, MAX_LEAD);
  target = data[ST_TX_SLOT] ? 0 : 1;
  if (random_chance(10)) begin
    // Lead outside the range, or the active slot
    if (random_chance(50)) lead = random_range(0, MIN_LEAD - 1);
    else target = 1 - target;
    apb.scw_prof_arm(target, lead, err);
    arms_tried++;
    return;
  end
  if (!data[ST_TX_RUN] || data[ST_TX_PENDING]) begin
    if (random_chance(30)) begin
      apb.scw_prof_arm(target, lead, err);
      arms_tried++;
    end
    return;
  end
  limit = chain_limit(int'(data[ST_TX_SLOT]));
  if (int'(data[ST_CHAIN_FRAMES+:8]) + lead < limit && random_chance(75)) begin
    deadline = cycle + longint'(limit + 2) * WORDS_PER_FRAME;
    while (int'(data[ST_CHAIN_FRAMES+:8]) + lead < limit && cycle < deadline) begin
      wait_cycles(random_range(1, WORDS_PER_FRAME));
      read_status(data);
    end
    if (!data[ST_TX_RUN] || data[ST_TX_PENDING]) return;
    target = data[ST_TX_SLOT] ? 0 : 1;
  end
  apb.scw_prof_arm(target, lead, err);
  arms_tried++;
  $display("random: arm of slot %0d lead %0d %s", target, lead, err ? "refused" : "accepted");

  // Now and then a DEC change right after the commit
  if (!err && random_chance(30)) begin
    deadline = cycle + longint'(lead + 2) * WORDS_PER_FRAME;
    while (data[ST_TX_SLOT] != target[0] && cycle < deadline) read_status(data);
    random_dec();
  end
endtask

// One DEC write with every field, now and then out of range. EARLY_STOP
// is drawn only with +stop_draw=1, so the draws of older entries keep their
// order.
task automatic random_dec();
  logic [31:0] data;
  int          iters;
  int          offset;
  bit          early_stop;
  bit          err;

  if (random_chance(10)) begin
    iters = random_chance(50) ? 0 : random_range(N_PROC + 1, 15);
    apb.scw_set_iters(iters, err);
    if (!err) fail($sformatf("ITERS %0d accepted", iters));
    return;
  end
  iters  = random_chance(30) ? random_range(iters_low, N_PROC) : random_range(N_PROC / 2, N_PROC);
  offset = random_chance(60) ? 1 : random_range(0, 3);
  early_stop = random_stop != 0 ? random_chance(50) : dec_q[DEC_EARLY_STOP];
  data = 32'(iters << DEC_ITERS_LSB) | 32'(offset << DEC_OFFSET_LSB) |
      32'(32'(early_stop) << DEC_EARLY_STOP);
  $display("random: cycle %0d DEC ITERS %0d OFFSET %0d EARLY_STOP %0d", cycle, iters, offset,
           early_stop);
  apb.apb_write(REG_DEC, data, err);
  if (err) fail($sformatf("DEC write of ITERS %0d OFFSET %0d refused", iters, offset));
endtask

// Client rate, full rate, bursts of frames, or a pause
task automatic random_client();
  source.burst_on  = 0;
  source.burst_off = 0;
  source.enable    = 1;
  case (random_below(5))
    0: source_load(random_range(100_000, 1_000_000), arg_prof);
    1: source.rate_num = 0;
    2: begin
      source_load(random_range(600_000, 1_000_000), arg_prof);
      source.burst_on  = random_range(1, 4) * WORDS_PER_FRAME;
      source.burst_off = random_range(1, 3) * WORDS_PER_FRAME;
    end
    3: source.enable = 0;
    default: source_load(989_756, arg_prof);
  endcase
endtask

// AWGN level, a clean line, or a short channel burst. A burst over
// position 0 may erase the valid map, so its blocks may go once.
task automatic random_noise();
  case (random_below(4))
    0: scw_dpi_chan_set_ebn0(chan, 30.0);
    1, 2: scw_dpi_chan_set_ebn0(chan, random_ebn0_low + real'(random_below(25)) / 10.0);
    default: begin
      sb.allow_gap();
      line.burst_kind  = random_chance(50) ? BURST_ZERO : BURST_NOISE;
      line.burst_ebn0  = -2.0;
      line.burst_words = random_range(1, 2 * NUM_PHASES);
      line.burst_tag   = longint'(cycle) + random_range(2, WORDS_PER_FRAME);
    end
  endcase
endtask

// STATUS, ERR, clears of ERR, snapshots and their words
task automatic random_reads();
  logic [31:0] data;
  int          count;
  count = random_range(1, 4);
  repeat (count) begin
    case (random_below(7))
      0, 1: begin
        status_read_t entry;
        read_status(entry.value);
        entry.at = cycle;
        random_status_reads.push_back(entry);
      end
      2: apb.read_ok(REG_ERR, data);
      3: apb.write_ok(REG_ERR, 32'(random_below(1 << 10)));
      4: apb.scw_status(random_chance(20));
      5: begin
        apb.write_ok(REG_SNAP, 32'(1 << SNAP_TAKE));
        if (HISTOGRAM != 0)
          for (int bin = 0; bin <= N_PROC; bin++)
            if (random_chance(40)) apb.read_ok(REG_HIST_BASE + 16'(4 * bin), data);
        apb.read_ok(REG_CNT_BASE + 16'(4 * random_below(NUM_CNT_WORDS)), data);
      end
      default: wait_cycles(random_range(1, 2 * NUM_PHASES));
    endcase
  end
endtask

// Loss of lock by a slip of the line, a long gap, or a short gap that
// misses alignment words without dropping lock
task automatic random_loss();
  int offset;
  sb.allow_gap();
  case (random_below(3))
    0: begin
      offset = int'(random_below(WORD_BITS));
      if (offset == int'(line.bit_offset)) offset = (offset + 1) % WORD_BITS;
      line.bit_offset = offset;
    end
    1: begin
      line.burst_kind  = BURST_GAP;
      line.burst_words = random_range(LOSS_MISSES * WORDS_PER_FRAME, 6 * WORDS_PER_FRAME);
      line.burst_tag   = longint'(cycle) + 2;
    end
    default: begin
      line.burst_kind  = BURST_GAP;
      line.burst_words = random_range(1, 2 * WORDS_PER_FRAME);
      line.burst_tag   = longint'(cycle) + 2;
    end
  endcase
endtask

// RX reset of random length, then a STATUS read in the first cycle after
task automatic random_rx_reset();
  status_read_t entry;
  sb.allow_gap();
  ctrl_now(ctrl_q[CTRL_TX_SRST], 1);
  wait_cycles(random_range(0, 3 * WORDS_PER_FRAME));
  ctrl_now(ctrl_q[CTRL_TX_SRST], 0);
  read_status(entry.value);
  entry.at = cycle;
  random_status_reads.push_back(entry);
endtask

// TX reset or TX_EN pulse, restarting under a random slot. Once the restart
// latency is known, some releases are placed so that word 0 of the new
// chain keeps the old frame grid. Lock then holds through the gap, and a
// change of slot reaches the receive path as an unannounced chain.
task automatic random_tx_reset();
  int              slot;
  bit              aligned;
  bit              by_enable;
  bit              err;
  longint unsigned grid;
  longint unsigned release_at;
  logic [31:0]     value;

  slot = int'(random_below(2));
  by_enable = random_chance(25);
  aligned = restart_latency >= 0 && tx_running && !by_enable && random_chance(60);
  grid = tx_first_word;
  sb.allow_gap();
  if (by_enable) apb.ctrl_write(0, 1, slot, 0, ctrl_q[CTRL_RX_SRST]);
  else apb.ctrl_write(1, 1, slot, 1, ctrl_q[CTRL_RX_SRST]);

  if (aligned) begin
    release_at = cycle + longint'(random_range(4, 60));
    while ((release_at + longint'(restart_latency) - grid) % WORDS_PER_FRAME != 0) release_at++;
    value = 32'((1 << CTRL_TX_EN) | (1 << CTRL_RX_EN) | (slot << CTRL_TX_SLOT)) | apb.ctrl_keep;
    write_at(release_at, REG_CTRL, value, err);
    if (err) fail("CTRL write ending a TX reset refused");
    tx_resets_aligned++;
    $display("random: TX restart under slot %0d released on the frame grid at %0d", slot,
             release_at);
  end else begin
    wait_cycles(random_range(0, 2 * WORDS_PER_FRAME));
    apb.ctrl_write(1, 1, slot, 0, ctrl_q[CTRL_RX_SRST]);
    release_at = cycle;
    $display("random: TX restart under slot %0d released at %0d%s", slot, release_at,
             by_enable ? " by TX_EN" : "");
  end

  // Restart latency from the first release
  if (restart_latency < 0) begin
    longint unsigned deadline;
    deadline = cycle + 4 * WORDS_PER_FRAME;
    while (!tx_running && cycle < deadline) @(posedge clk);
    if (!tx_running) fail("TX path did not restart after its reset");
    else restart_latency = int'(tx_first_word - release_at);
    $display("random: TX restart %0d cycles after the release", restart_latency);
  end
endtask

// Rewrites the slot that neither path holds with a reference or variant
// profile
task automatic random_reload();
  logic [31:0] data;
  int          slot;
  int          id;

  read_status(data);
  slot = data[ST_TX_SLOT] ? 0 : 1;
  if (data[ST_TX_PENDING] || data[ST_RX_ARMED] || !data[ST_TX_RUN] ||
      data[ST_TX_IN_USE+slot] || data[ST_RX_IN_USE+slot])
    return;

  // A running TX path ignores TX_SLOT, which only names the slot of a restart
  if (int'(ctrl_q[CTRL_TX_SLOT]) == slot) apb.ctrl_write(1, 1, 1 - slot, 0, 0);
  case (random_below(3))
    0: id = random_m3 != 0 ? PROF_5_6_M3 : PROF_5_6;
    1: id = random_m3 != 0 ? PROF_7_8_M3 : PROF_7_8;
    default: id = PROF_VARIANT + int'(random_below(NUM_VARIANTS));
  endcase
  load_slot(slot, id);
  slot_prof[slot] = id;
  $display("random: slot %0d reloaded with profile %0d at cycle %0d", slot, id, cycle);
endtask

// Frames of the receive model, for tracing a failure to its frame
task automatic dump_model_frames();
  for (longint n = 0; n < scw_dpi_rx_frames(rx_model); n++) begin
    int     slot, valid, deliver, lock_start, blocks;
    longint closing;
    if (scw_dpi_rx_frame(rx_model, n, slot, valid, deliver, lock_start, closing, blocks) == 0)
      continue;
    $display("frame: %0d slot %0d valid %0d deliver %0d lock start %0d closing word %0d blocks %0d",
             n, slot, valid, deliver, lock_start, closing, blocks);
  end
endtask

// ============================================================================
// random_ops
// ============================================================================
// Operations are drawn from the seed until the run has lasted +frames
// frames. Every block, line word, arm verdict, counter snapshot, ERR read
// and RX_IN_USE bit is judged against the model by the monitors of the
// testbench. The TX fields of every STATUS read drawn here are compared with
// the transmit model in the read's setup cycle.
task automatic test_random_ops();
  longint unsigned stop_at;
  int              tx_reads_compared = 0;
  int              tx_reads_differ = 0;

  void'($value$plusargs("ebn0_low=%f", random_ebn0_low));
  void'($value$plusargs("iters_low=%d", iters_low));
  void'($value$plusargs("m3=%d", random_m3));
  void'($value$plusargs("stop_draw=%d", random_stop));
  random_state ^= 64'(seed) * 64'h9E37_79B9_7F4A_7C15;
  void'(random_below(1));
  read_weights();

  bring_up(arg_prof, arg_ebn0, arg_iters);
  make_variants();
  slot_prof[0] = arg_prof;
  slot_prof[1] = partner_prof(arg_prof);
  record_tx_status = 1;
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  // Operations
  stop_at = cycle + longint'(arg_frames) * WORDS_PER_FRAME;
  while (cycle < stop_at) begin
    random_op_t op;
    op = draw_op();
    $display("random: cycle %0d %s", cycle, op_name[op]);
    case (op)
      OP_SWITCH:   random_switch();
      OP_DEC:      random_dec();
      OP_CLIENT:   random_client();
      OP_NOISE:    random_noise();
      OP_READ:     random_reads();
      OP_LOSS:     random_loss();
      OP_RX_RESET: random_rx_reset();
      OP_TX_RESET: random_tx_reset();
      OP_RELOAD:   random_reload();
      default:     wait_cycles(random_range(NUM_PHASES, 2 * WORDS_PER_FRAME));
    endcase
    op_done[op]++;
    wait_cycles(random_range(1, WORDS_PER_FRAME / 2));
  end

  // Settle on the last state and drain. A gap or slip drawn last drops
  // lock only after four missed alignment words, so lock is awaited after
  // that time.
  line.burst_tag   = -1;
  source.burst_on  = 0;
  source.burst_off = 0;
  source.enable    = 1;
  source_load(arg_load, arg_prof);
  wait_frames(LOSS_MISSES + 2);
  wait_status(ST_RX_LOCK, 1, 16);
  wait_frames(2);
  drain();
  if ($test$plusargs("dump_frames")) dump_model_frames();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  foreach (op_done[i]) $display("random: %0d %s", op_done[i], op_name[i]);
  $display("random: RX_SWITCHES %0d, UNANNOUNCED %0d, LOCK_GAIN %0d, LOCK_LOSS %0d, AW_MISS %0d",
           apb.counters[CNT_RX_SWITCHES], apb.counters[CNT_UNANNOUNCED],
           apb.counters[CNT_LOCK_GAIN], apb.counters[CNT_LOCK_LOSS], apb.counters[CNT_AW_MISS]);
  $display("random: %0d arms written, %0d TX resets on the frame grid", arms_tried,
           tx_resets_aligned);

  // TX fields of STATUS in the setup cycle of each read
  foreach (random_status_reads[i]) begin
    longint unsigned setup;
    setup = random_status_reads[i].at - 1;
    if (!tx_status_of.exists(setup) || !tx_status_of.exists(setup - 3)) continue;
    tx_reads_compared++;
    if (tx_fields(random_status_reads[i].value) != tx_status_of[setup]) begin
      tx_reads_differ++;
      if (tx_reads_differ <= 4)
        fail($sformatf("status: read with setup cycle %0d has TX fields 0x%05h, model 0x%05h",
                       setup, tx_fields(random_status_reads[i].value), tx_status_of[setup]));
    end
  end
  $display("status: %0d TX field reads compared, %0d differ", tx_reads_compared, tx_reads_differ);
endtask

// ============================================================================
// rx_reset_err
// ============================================================================
// RX resets in lock and in hunt, each followed by ERR reads in the first
// cycle after the reset and after the next lock, then a loss of lock by an
// input gap. Every ERR read is compared with the model, which raises
// ERR.LOCK_LOSS only for lock dropped by missed alignment words, the event
// that the LOCK_LOSS counter counts.
task automatic rx_reset_and_read(int hold, string what);
  logic [31:0] data;
  longint unsigned stop_at;
  longint          first_set = -1;

  sb.allow_gap();
  apb.write_ok(REG_ERR, 32'h3FF);
  apb.read_ok(REG_ERR, data);
  ctrl_now(0, 1);
  $display("reset: RX reset %s from the access cycle %0d", what, cycle - 1);

  // ERR read back to back while the path is held in reset
  stop_at = cycle + longint'(hold);
  while (cycle < stop_at) begin
    apb.read_ok(REG_ERR, data);
    if (data[ERR_LOCK_LOSS] && first_set < 0) first_set = longint'(cycle) - 2;
  end
  ctrl_now(0, 0);
  apb.read_ok(REG_ERR, data);
  $display("reset: ERR 0x%03h in the first cycle after it (setup cycle %0d)", data[9:0],
           cycle - 2);
  if (first_set >= 0)
    $display("reset: ERR.LOCK_LOSS first read set with setup cycle %0d", first_set);
  wait_status(ST_RX_LOCK, 1, 8);
  apb.read_ok(REG_ERR, data);
  $display("reset: ERR 0x%03h after the next lock", data[9:0]);
endtask

task automatic test_rx_reset_err();
  logic [31:0] data;
  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  // In lock, then in hunt just after a release
  rx_reset_and_read(40, "in lock");
  wait_frames(2);
  sb.allow_gap();
  ctrl_now(0, 1);
  wait_cycles(8);
  ctrl_now(0, 0);
  wait_frames(1);
  rx_reset_and_read(40, "in hunt");
  wait_delivering(8);

  // Lock dropped by a gap sets the bit
  sb.allow_gap();
  apb.write_ok(REG_ERR, 32'h3FF);
  line.burst_kind  = BURST_GAP;
  line.burst_words = 5 * WORDS_PER_FRAME;
  line.burst_tag   = longint'(cycle) + 2;
  wait_status(ST_RX_LOCK, 0, 7);
  wait_frames(1);
  apb.read_ok(REG_ERR, data);
  $display("reset: ERR 0x%03h after a gap of five frames", data[9:0]);
  wait_status(ST_RX_LOCK, 1, 10);
  drain();
  check_tx_figures();
  check_rx_figures(2 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  if (apb.counters[CNT_LOCK_LOSS] != 1)
    fail($sformatf("%0d lock losses counted, one gap made", apb.counters[CNT_LOCK_LOSS]));
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_random_test(string name, output bit found);
  found = 1;
  case (name)
    "random_ops":   test_random_ops();
    "rx_reset_err": test_rx_reset_err();
    default:        found = 0;
  endcase
endtask
