// ============================================================================
// tb_feature_tests.svh : top-level tests of builds, races and corner cases
// ============================================================================

// ============================================================================
// Common helpers
// ============================================================================
// The cycle value read just after a rising edge names that edge. A transfer
// started after edge c has its setup at edge c + 1 and its access at c + 2.
task automatic wait_for_cycle(longint unsigned target);
  while (cycle < target) @(posedge clk);
endtask

// Transfer whose access edge is at cycle target
task automatic write_at(longint unsigned target, logic [15:0] addr, logic [31:0] data,
                        output bit err);
  if (cycle + 2 > target) begin
    fail($sformatf("write to 0x%04h at cycle %0d asked for after cycle %0d", addr, target, cycle));
    err = 0;
    return;
  end
  wait_for_cycle(target - 2);
  apb.apb_write(addr, data, err);
  if (cycle != target) fail($sformatf("write meant for cycle %0d came at %0d", target, cycle));
endtask

// Model-made line stream on rx_llr, word 0 of generator frame f at tag 72 f
task automatic start_injection(int prof, int unsigned load_ppm);
  line.gen = scw_dpi_tx_new(Z);
  scw_dpi_tx_set_slot(line.gen, 0, prof, 1);
  scw_dpi_tx_set_slot(line.gen, 1, partner_prof(prof), 1);
  scw_dpi_tx_start(line.gen, 0, 0);
  line.set_generator_load(load_ppm, slots_of(prof));
  line.mode = MODE_INJECT;
endtask

// Arms a switch at the far end once its chain is long enough. Returns the
// generator cycle of the accepted arm.
task automatic generator_arm(int slot, int lead, output longint arm_cycle);
  int attempts = 0;
  forever begin
    @(negedge clk);
    if (scw_dpi_tx_arm(line.gen, line.gen_cycle, slot, lead) != 0) begin
      arm_cycle = line.gen_cycle;
      return;
    end
    attempts++;
    if (attempts > 40 * WORDS_PER_FRAME) begin
      fail("generator arm never accepted");
      arm_cycle = -1;
      return;
    end
  end
endtask

// Restarts the far end under slot at its next frame boundary, so the
// alignment word keeps its place on the line
task automatic generator_restart(int slot);
  longint boundary;
  @(negedge clk);
  boundary = (line.gen_cycle + WORDS_PER_FRAME - 1) / WORDS_PER_FRAME * WORDS_PER_FRAME;
  while (line.gen_cycle != boundary) @(negedge clk);
  scw_dpi_tx_reset(line.gen);
  scw_dpi_tx_start(line.gen, boundary, slot);
endtask

// First frame start at or after a cycle, on a grid of frame starts
function automatic longint unsigned frame_start_after(longint unsigned grid, longint unsigned at);
  if (at <= grid) return grid;
  return grid + (at - grid + WORDS_PER_FRAME - 1) / WORDS_PER_FRAME * WORDS_PER_FRAME;
endfunction

function automatic int info_columns(int prof);
  return NUM_COLS - rows_of(prof);
endfunction

task automatic read_status(output logic [31:0] value);
  apb.read_ok(REG_STATUS, value);
  apb.status = value;
endtask

// ----------------------------------------------------------------------------
// Receive cycle of every line word, by tag
// ----------------------------------------------------------------------------
bit              record_tags = 0;
longint unsigned rx_cycle_of_tag[longint];

always @(posedge clk) begin
  if (record_tags && line.rx_tag >= 0) rx_cycle_of_tag[line.rx_tag] = cycle;
end

// ----------------------------------------------------------------------------
// Latency over a run of frames
// ----------------------------------------------------------------------------
// Frames f = 0, 1, ... have word 0 at tag base + 72 f and their start 48
// cycles earlier. Frames up to last_frame are under prof_before and later
// frames under prof_after. With last_short the frame last_frame is a
// chain's last, with fewer block slots. A negative last_frame means no
// switch. Blocks are framed by the rule of the
// Interface Specification (section 3) from their take cycles. A position's
// latency runs from its last LLR at rx_llr to the delivery of the block that
// holds its last payload bit. Frames from the first delivered block on must
// be delivered whole, and a missing block counts as lost.
typedef struct {
  int worst;
  int worst_last;
  int missing;
  int missing_last;
  int positions;
} latency_t;

function automatic latency_t frame_latency(longint base, longint take[$], int frames, int last_frame,
                                           bit last_short, int prof_before, int prof_after);
  latency_t        result;
  int unsigned     seq = 0;
  int unsigned     first_seq;
  bit              any = 0;
  tag_cycles_t     end_cycle;

  result.worst = -1;
  result.worst_last = -1;
  result.missing = 0;
  result.missing_last = 0;
  result.positions = 0;
  foreach (sb.out_cycle[s]) begin
    if (!any || s < first_seq) first_seq = s;
    any = 1;
  end
  if (!any) return result;
  end_cycle = rx_cycles_by_tag();

  for (int frame = 0; frame < frames; frame++) begin
    longint start;
    int     ready = 0;
    int     prof;
    int     slots;
    int     k;
    int     blocks;
    start = base + longint'(frame) * WORDS_PER_FRAME - TX_MAP_LEAD;
    prof  = (last_frame >= 0 && frame > last_frame) ? prof_after : prof_before;
    k     = info_columns(prof);
    slots = frame == last_frame && last_short ? tb_last_slots(rows_of(prof), memory_of(prof), Z) :
        slots_of(prof);
    while (seq + ready < take.size() && take[seq+ready] < start) ready++;
    blocks = ready < slots ? ready : slots;
    if (seq >= first_seq && blocks > 0) begin
      for (int pos = 0; pos < POS_PER_FRAME; pos++) begin
        longint first_bit = longint'(pos) * k * Z;
        longint last_bit = longint'(pos + 1) * k * Z - 1;
        longint payload_end = OH_BITS + longint'(CLIENT_W) * blocks - 1;
        longint tag;
        int     block;
        int     latency;
        if (last_bit > payload_end) last_bit = payload_end;
        if (last_bit < OH_BITS || last_bit < first_bit) continue;
        block = int'((last_bit - OH_BITS) / CLIENT_W);
        tag   = base + longint'(frame) * WORDS_PER_FRAME + NUM_PHASES * pos + NUM_PHASES - 1;
        if (!end_cycle.exists(tag)) continue;
        if (!sb.out_cycle.exists(seq + block)) begin
          result.missing++;
          if (frame == last_frame) result.missing_last++;
          continue;
        end
        latency = int'(sb.out_cycle[seq+block] - end_cycle[tag]);
        result.positions++;
        if (latency > result.worst) result.worst = latency;
        if (frame == last_frame && latency > result.worst_last) result.worst_last = latency;
      end
    end
    seq += blocks;
  end
  return result;
endfunction

task automatic report_latency(string name, latency_t figures);
  $display("perf: %s latency %0d cycles over %0d positions, last frame %0d, limit 360, bound %0d at bit offset %0d",
           name, figures.worst, figures.positions, figures.worst_last, latency_bound(),
           line.bit_offset);
  if (figures.positions == 0) fail("perf: no latency measured");
  if (figures.worst > 360) fail($sformatf("perf: latency %0d above 360 cycles", figures.worst));
  if (figures.worst > latency_bound())
    fail($sformatf("perf: latency %0d above the bound of %0d cycles", figures.worst,
                   latency_bound()));
  if (figures.missing != 0)
    fail($sformatf("perf: %0d positions whose last block never left (%0d in the last frame)",
                   figures.missing, figures.missing_last));
endtask

// ============================================================================
// rxonly_e2e
// ============================================================================
// The far end is the model's transmitter. TX_EN is set to show that a build
// without the TX path keeps its TX ports quiet.
task automatic test_rxonly_e2e();
  int          switches = 0;
  logic [31:0] data;
  bit          err;
  int          slot = 0;
  void'($value$plusargs("switches=%d", switches));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_injection(arg_prof, arg_load);
  apb.ctrl_write(1, 1, 0, 0, 0);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  read_status(data);
  if (data[ST_TX_RUN] || data[ST_TX_IN_USE+:2] != 2'b00 || data[ST_CHAIN_FRAMES+:8] != 0)
    fail($sformatf("STATUS 0x%08h shows a TX path in a receive-only build", data));
  apb.scw_prof_arm(1, 8, err);
  if (!err) fail("arm accepted without a TX path");
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_ARM_REFUSED]) fail("ERR.ARM_REFUSED not set by the arm");
  if (data[ERR_TX_SLOT_INV]) fail("ERR.TX_SLOT_INV set without a TX path");

  for (int n = 0; n < switches; n++) begin
    longint arm_cycle;
    slot = 1 - slot;
    generator_arm(slot, 8, arm_cycle);
    wait_frames(8 + 2 * N_PROC / 3 + 4);
    read_status(data);
    if (data[ST_RX_SLOT] != slot[0]) fail($sformatf("receive path not on slot %0d", slot));
  end

  wait_frames(arg_frames);
  line.gen_clients = 0;
  wait_frames(12);
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  if (apb.counters[CNT_RX_SWITCHES] != switches)
    fail($sformatf("%0d receive switches counted, %0d made", apb.counters[CNT_RX_SWITCHES],
                   switches));
  if (apb.counters[CNT_UNANNOUNCED] != 0) fail("switch counted as unannounced");
endtask

// ============================================================================
// slot_claim
// ============================================================================
// The lock-start frame claims slot 0 as it enters the window. The model's
// aligner gives the closing word of its aligned word 0, and the claim falls
// in the window entry cycle that follows. A slot write (or a load command) is
// swept in one-cycle steps across that claim. A write whose setup cycle comes
// before the claim is accepted and the frame enters invalid. A write whose
// setup cycle meets the claim or follows it is refused.
localparam int CLAIM_RELEASE_PHASE = 30;

task automatic claim_prepare();
  logic [31:0] data;
  bit          err;
  int          polls = 0;
  apb.ctrl_write(0, 1, 0, 0, 1);
  wait_cycles(20);
  read_status(data);
  if (data[ST_RX_IN_USE+:2] != 2'b00) fail("slot still in receive use in RX reset");
  if (!data[ST_SLOT_VALID]) begin
    apb.apb_write(REG_PROF_CMD, 32'(1 << PCMD_LOAD), err);
    if (err) fail("reload of slot 0 refused in RX reset");
    do begin
      apb.read_ok(REG_PROF_STATUS, data);
      polls++;
    end while (data[PST_BUSY] && polls < 100);
    if (!data[PST_VALID]) fail("slot 0 not valid after its reload");
  end
  apb.write_ok(REG_ERR, 32'h3FF);
endtask

// Releases RX_SRST at a fixed phase of the line frames
task automatic claim_release(output longint unsigned release_at);
  while ((line.rx_tag % WORDS_PER_FRAME) != CLAIM_RELEASE_PHASE) @(posedge clk);
  apb.ctrl_write(0, 1, 0, 0, 0);
  release_at = cycle;
endtask

function automatic longint model_closing(longint number);
  int slot, valid, deliver, lock_start, blocks;
  longint closing;
  if (scw_dpi_rx_frame(rx_model, number, slot, valid, deliver, lock_start, closing, blocks) == 0)
    return -1;
  return valid != 0 ? closing : -1;
endfunction

// Window entry cycle of the first valid frame whose closing word follows a
// cycle, by the model's aligner, or -1 while no such frame has entered
function automatic longint model_entry_after(longint after);
  for (longint number = 0; number < scw_dpi_rx_frames(rx_model); number++) begin
    longint closing;
    closing = model_closing(number);
    if (closing > after) return closing + WINDOW_ENTRY_DELAY;
  end
  return -1;
endfunction

task automatic test_slot_claim();
  longint unsigned release_at;
  longint          claim_offset[2];
  int              span = 6;
  bit              load_mode;
  int              first_refused = -1000;
  int              wrong = 0;
  bit              read_before = 0;
  bit              read_on = 0;
  logic [31:0]     entry;
  void'($value$plusargs("span=%d", span));
  load_mode = arg_mode == "load";

  // The receive model follows the line for the claim cycle alone, because it
  // does not see the slot writes that make frames enter invalid
  bring_up(arg_prof, -1.0, N_PROC);
  reg_compare = 0;
  start_injection(arg_prof, 0);
  line.gen_clients = 0;
  entry = 32'(tb_prof_entry(arg_prof, 0, 0, 0));

  // Back-to-back STATUS reads across the claim, their setup cycles on one
  // parity in each phase
  for (int phase = 0; phase < 2; phase++) begin
    logic [31:0] data;
    longint      deadline, claim;
    longint      setups[$];
    bit          in_use[$];
    claim_prepare();
    claim_release(release_at);
    wait_cycles(longint'(phase) + 8);
    deadline = longint'(release_at) + 8 * WORDS_PER_FRAME;
    claim = -1;
    while (longint'(cycle) < deadline && (claim < 0 || longint'(cycle) < claim + 8)) begin
      setups.push_back(longint'(cycle) + 1);
      apb.read_ok(REG_STATUS, data);
      in_use.push_back(data[ST_RX_IN_USE]);
      if (claim < 0) claim = model_entry_after(longint'(release_at));
    end
    if (claim < 0) begin
      fail("claim: the model found no frame after the RX reset");
      return;
    end
    foreach (setups[i]) begin
      if (setups[i] == claim - 1) read_before = 1;
      if (setups[i] == claim) read_on = 1;
      if (in_use[i] != (setups[i] >= claim)) begin
        wrong++;
        if (wrong <= 4)
          fail($sformatf(
               "claim: read with setup cycle %0d shows RX_IN_USE[0] %0d, claim in cycle %0d",
               setups[i],
               in_use[i],
               claim
               ));
      end
    end
    claim_offset[phase] = claim - longint'(release_at);
    $display("claim: phase %0d, claim %0d cycles after the release, %0d reads, %0d wrong", phase,
             claim_offset[phase], setups.size(), wrong);
  end
  if (!read_before || !read_on)
    fail($sformatf("claim: no read with its setup cycle %s the claim",
                   read_before ? "on" : "just before"));
  if (claim_offset[0] != claim_offset[1]) fail("claim: the claim moved between the two phases");

  // Sweep of the write, by access offset from the release, around the access
  // whose setup cycle is the claim
  for (longint offset = claim_offset[0] + 1 - span; offset <= claim_offset[0] + 3; offset++) begin
    logic [31:0] status_value, error_bits;
    longint      claim;
    bit          refused;
    claim_prepare();
    claim_release(release_at);
    if (load_mode) write_at(release_at + offset, REG_PROF_CMD, 32'(1 << PCMD_LOAD), refused);
    else write_at(release_at + offset, apb.entry_addr(0, 0, 0, 0), entry, refused);
    wait_frames(3);
    read_status(status_value);
    apb.read_ok(REG_ERR, error_bits);
    claim = model_entry_after(longint'(release_at));
    $display("claim: write at access %0d %s, claim at %0d, RX_IN_USE %b, RX_RUN %0d, ERR 0x%03h",
             offset, refused ? "refused" : "accepted", claim - longint'(release_at),
             status_value[ST_RX_IN_USE+:2], status_value[ST_RX_RUN], error_bits[9:0]);
    if (claim < 0) begin
      fail("claim: the model found no frame after the RX reset");
      continue;
    end
    if (refused != (longint'(release_at) + offset - 1 >= claim))
      fail($sformatf("claim: write with setup cycle %0d %s, claim in cycle %0d",
                     longint'(release_at) + offset - 1, refused ? "refused" : "accepted", claim));
    if (refused) begin
      if (!error_bits[ERR_SLOT_IN_USE]) fail("claim: refused write without ERR.SLOT_IN_USE");
      if (error_bits[ERR_RX_SLOT_INV])
        fail($sformatf("claim: write at %0d refused, yet a frame entered invalid", offset));
      if (!status_value[ST_SLOT_VALID]) fail("claim: refused write cleared the valid bit");
      if (!status_value[ST_RX_IN_USE]) fail("claim: refused write, yet slot 0 is not in use");
      if (first_refused == -1000) first_refused = int'(offset);
    end else begin
      if (error_bits[ERR_SLOT_IN_USE]) fail("claim: accepted write set ERR.SLOT_IN_USE");
      if (!error_bits[ERR_RX_SLOT_INV])
        fail($sformatf(
             "claim: write at %0d accepted and the frame claimed the slot being written", offset));
      if (!load_mode && status_value[ST_SLOT_VALID])
        fail("claim: accepted write left slot 0 valid");
    end
  end
  if (first_refused == -1000) fail("claim: no write in the sweep was refused");
  if (first_refused == int'(claim_offset[0] + 1 - span))
    fail("claim: no write in the sweep was accepted");
  $display("claim: first refused write at access %0d", first_refused);
  apb.ctrl_write(0, 1, 0, 0, 1);
  check_scoreboard(arg_prof);
endtask

// ============================================================================
// arm_commit
// ============================================================================
// Arms are placed with their setup cycle on exact cycles around two frame
// starts: the one at which CHAIN_FRAMES + LEAD reaches the chain limit of
// the chain's memory (20 or 28 frames), and the commit
// that starts the next chain. The rules are checked in the setup cycle,
// after a frame start in that cycle. The model's answer for every arm is
// compared by the monitor in tb_top.
task automatic arm_on(longint unsigned setup, int slot, bit expect_accept, string what);
  bit err;
  write_at(setup + 1, REG_ARM, 32'((MAX_LEAD << ARM_LEAD_LSB) | slot), err);
  if (err == expect_accept)
    fail($sformatf("arm %s, setup cycle %0d, %s", what, setup, err ? "refused" : "accepted"));
endtask

task automatic test_arm_commit();
  longint unsigned chain_start;
  longint unsigned boundary;
  longint unsigned accepted_at;
  longint unsigned commit;
  logic [31:0]     data;
  int              slot = 0;

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait (tx_running);
  chain_start = tx_first_word - TX_MAP_LEAD;

  for (int round = 0; round < 2; round++) begin
    int target;
    target   = 1 - slot;

    // CHAIN_FRAMES becomes the chain limit less MAX_LEAD at this frame
    // start, the limit being that of the memory of the chain's slot
    boundary = chain_start + longint'(chain_limit(slot) - MAX_LEAD - 1) * WORDS_PER_FRAME;
    if (round == 0) begin
      arm_on(boundary - 2, target, 0, "two cycles before the chain limit");
      arm_on(boundary, target, 1, "in the cycle of the chain limit");
      accepted_at = boundary + 1;
    end else begin
      arm_on(boundary - 1, target, 0, "one cycle before the chain limit");
      arm_on(boundary + 1, target, 1, "one cycle after the chain limit");
      accepted_at = boundary + 2;
    end

    // Taken by the first frame start after the access cycle, then LEAD
    // frames of countdown
    commit = frame_start_after(chain_start, accepted_at + 1) +
        longint'(MAX_LEAD) * WORDS_PER_FRAME;
    if (round == 0) begin
      arm_on(commit - 2, slot, 0, "two cycles before the commit");
      arm_on(commit, slot, 0, "in the commit cycle");
      arm_on(commit + 2, slot, 0, "two cycles after the commit");
    end else begin
      arm_on(commit - 1, slot, 0, "one cycle before the commit");
      arm_on(commit + 1, slot, 0, "one cycle after the commit");
    end
    wait_cycles(60);
    read_status(data);
    if (data[ST_TX_SLOT] != target[0] || data[ST_TX_PENDING])
      fail($sformatf("after the commit STATUS is 0x%08h, slot %0d wanted with nothing pending",
                     data, target));
    if (data[ST_CHAIN_FRAMES+:8] != 1)
      fail($sformatf("CHAIN_FRAMES %0d just after the commit", data[ST_CHAIN_FRAMES+:8]));
    apb.read_ok(REG_ERR, data);
    if (!data[ERR_ARM_REFUSED]) fail("ERR.ARM_REFUSED not set");
    apb.write_ok(REG_ERR, 32'(1 << ERR_ARM_REFUSED));
    chain_start = commit;
    slot = target;
  end

  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  if (apb.counters[CNT_RX_SWITCHES] != 2)
    fail($sformatf("%0d receive switches counted, 2 made", apb.counters[CNT_RX_SWITCHES]));
  if (apb.counters[CNT_UNANNOUNCED] != 0) fail("switch counted as unannounced");
endtask

// ============================================================================
// status_fields
// ============================================================================
// The TX fields of STATUS are compared with the transmit model in the setup
// cycle of each read. The receive fields follow the order of lock, arm and
// switch, and SLOT_VALID follows the loads.
typedef struct {
  longint unsigned at;
  logic [31:0]     value;
} status_read_t;

bit              record_tx_status = 0;
int              tx_status_of     [longint unsigned];

function automatic int tx_fields(logic [31:0] value);
  return int'(value[ST_TX_RUN]) | int'(value[ST_TX_SLOT]) << 1 | int'(value[ST_TX_PENDING]) << 2 |
      int'(value[ST_COUNTDOWN+:4]) << 4 | int'(value[ST_CHAIN_FRAMES+:8]) << 8 |
      int'(value[ST_TX_IN_USE+:2]) << 16;
endfunction

// Every model call of a cycle is made at its rising edge, so the state of
// that cycle is read at the falling edge that follows.
always @(negedge clk) begin
  if (record_tx_status && tx_running && tx_model >= 0) begin
    int run, slot, pending, countdown, chain_frames, in_use;
    scw_dpi_tx_status(tx_model, longint'(cycle - 1), run, slot, pending, countdown, chain_frames);
    in_use = scw_dpi_tx_in_use(tx_model, longint'(cycle - 1));
    tx_status_of[cycle-1] = run | slot << 1 | pending << 2 | countdown << 4 | chain_frames << 8 |
        in_use << 16;
  end
end

task automatic poll_status(int frames, ref status_read_t reads[$]);
  longint unsigned stop_at;
  stop_at = cycle + longint'(frames) * WORDS_PER_FRAME;
  while (cycle < stop_at) begin
    status_read_t entry;
    read_status(entry.value);
    entry.at = cycle;
    reads.push_back(entry);
    wait_cycles(3 + reads.size() % 5);
  end
endtask

task automatic test_status_fields();
  status_read_t reads     [$];
  int           target;
  logic [31:0]  data;
  int           tx_compared = 0;
  int           tx_mismatched = 0;
  bit           seen_lock = 0, seen_armed = 0, seen_both = 0, seen_target = 0;
  int           order_errors = 0;
  bit           err;
  int           cause;

  bring_up(arg_prof, arg_ebn0, arg_iters);
  record_tx_status = 1;
  read_status(data);
  if (data[ST_SLOT_VALID+:2] != 2'b11) fail("SLOT_VALID not 11 after both loads");
  if (data[ST_TX_RUN] || data[ST_RX_LOCK] || data[ST_RX_RUN] || data[ST_TX_IN_USE+:2] != 0 ||
      data[ST_RX_IN_USE+:2] != 0)
    fail($sformatf("STATUS 0x%08h with both paths off", data));
  start_loopback(arg_prof, arg_load);
  poll_status(8, reads);
  arm_when_allowed(10, target);
  poll_status(10 + 2 * N_PROC / 3 + 6, reads);

  // TX fields of each read against the model in its setup cycle, the cycle
  // before its access
  foreach (reads[i]) begin
    longint unsigned setup;
    setup = reads[i].at - 1;
    if (!tx_status_of.exists(setup)) continue;
    tx_compared++;
    if (tx_fields(reads[i].value) != tx_status_of[setup]) begin
      tx_mismatched++;
      if (tx_mismatched <= 6)
        $display("status: setup cycle %0d read TX fields 0x%05h, model 0x%05h", setup,
                 tx_fields(reads[i].value), tx_status_of[setup]);
    end
  end
  $display("status: TX fields of %0d reads compared in their setup cycle, %0d differ",
           tx_compared, tx_mismatched);
  if (tx_mismatched != 0)
    fail($sformatf("status: %0d reads differ from the model in their TX fields", tx_mismatched));
  if (tx_compared < 50)
    fail($sformatf("status: only %0d reads had TX fields to compare", tx_compared));

  // Receive fields in their order
  foreach (reads[i]) begin
    logic [31:0] value;
    value = reads[i].value;
    if (value[ST_SLOT_VALID+:2] != 2'b11) order_errors++;
    if (!value[ST_RX_LOCK]) begin
      if (seen_lock) order_errors++;
      if (value[ST_RX_RUN] || value[ST_RX_ARMED]) order_errors++;
      continue;
    end
    seen_lock = 1;
    if (value[ST_RX_ARMED]) begin
      seen_armed = 1;
      if (!value[ST_RX_IN_USE+target]) order_errors++;
    end
    if (value[ST_RX_IN_USE+:2] == 2'b11) seen_both = 1;
    if (value[ST_RX_SLOT] == target[0]) seen_target = 1;
    else if (seen_target) order_errors++;
    if (!seen_target && !seen_armed && value[ST_RX_RUN] &&
        value[ST_RX_IN_USE+:2] != 2'b01)
      order_errors++;
  end
  if (order_errors != 0) fail($sformatf("status: %0d reads break the receive order", order_errors));
  if (!seen_lock || !seen_armed || !seen_both || !seen_target)
    fail($sformatf("status: lock %0d, armed %0d, both slots in use %0d, new slot %0d not all seen",
                   seen_lock, seen_armed, seen_both, seen_target));
  read_status(data);
  if (!data[ST_RX_RUN] || data[ST_RX_ARMED] || data[ST_RX_SLOT] != target[0])
    fail($sformatf("STATUS 0x%08h after the switch", data));

  // The old slot is released by both paths, then rewritten and loaded
  begin
    int polls = 0;
    do begin
      read_status(data);
      polls++;
    end while ((data[ST_TX_IN_USE+:2] != 2'(1 << target) ||
                data[ST_RX_IN_USE+:2] != 2'(1 << target)) && polls < 400);
    if (data[ST_RX_IN_USE+:2] != 2'(1 << target) || data[ST_TX_IN_USE+:2] != 2'(1 << target))
      fail($sformatf("old slot still in use: STATUS 0x%08h", data));
  end
  apb.apb_write(apb.entry_addr(1 - target, 0, 0, 0),
                32'(tb_prof_entry(target == 1 ? arg_prof : partner_prof(arg_prof), 0, 0, 0)), err);
  if (err) fail("write to the released slot refused");
  read_status(data);
  if (data[ST_SLOT_VALID+:2] != 2'(1 << target))
    fail($sformatf("SLOT_VALID %b after a write to slot %0d", data[ST_SLOT_VALID+:2], 1 - target));
  load_slot(1 - target, target == 1 ? arg_prof : partner_prof(arg_prof));
  read_status(data);
  if (data[ST_SLOT_VALID+:2] != 2'b11) fail("SLOT_VALID not 11 after the reload");

  // Counters before any clear against the model
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();

  // SNAP.CLEAR with the line quiet: the first snapshot holds every event,
  // the live counters restart, and a later TAKE alone clears nothing.
  begin
    int unsigned taken_before, delivered_before;
    longint      gains_before;
    taken_before = source.taken;
    delivered_before = sink.count;
    apb.scw_status(1);
    if (apb.counters[CNT_TX_BLOCKS] != taken_before || apb.counters[CNT_RX_BLOCKS] != delivered_before)
      fail($sformatf("SNAP with CLEAR: TX_BLOCKS %0d RX_BLOCKS %0d, expected %0d and %0d",
                     apb.counters[CNT_TX_BLOCKS], apb.counters[CNT_RX_BLOCKS], taken_before,
                     delivered_before));
    gains_before = apb.counters[CNT_LOCK_GAIN];
    if (gains_before != 1) fail($sformatf("LOCK_GAIN %0d before the clear", gains_before));
    source.enable = 1;
    wait_frames(6);
    drain();
    apb.scw_status(0);
    $display("snap: after the clear %0d blocks taken and %0d delivered, counters %0d and %0d",
             source.taken - taken_before, sink.count - delivered_before,
             apb.counters[CNT_TX_BLOCKS], apb.counters[CNT_RX_BLOCKS]);
    if (apb.counters[CNT_TX_BLOCKS] != source.taken - taken_before)
      fail("TX_BLOCKS did not restart at the clear");
    if (apb.counters[CNT_RX_BLOCKS] != sink.count - delivered_before)
      fail("RX_BLOCKS did not restart at the clear");
    if (apb.counters[CNT_LOCK_GAIN] != 0) fail("LOCK_GAIN not cleared");
    if (apb.counter48(CNT_DEC_LO) == 0 || apb.counter48(CNT_DEC_LO) % POS_BITS != 0)
      fail("decoded bits after the clear not a positive number of positions");
    data = apb.counters[CNT_TX_BLOCKS];
    apb.scw_status(0);
    if (apb.counters[CNT_TX_BLOCKS] != data) fail("SNAP.TAKE alone changed TX_BLOCKS");
  end
  check_error_free();
endtask

// ============================================================================
// status_edges
// ============================================================================
// STATUS is read back to back across the first receive claim after lock and
// across the release of the old slot after a switch. The model gives both
// cycles ahead of time, and a gap of one cycle puts the setup cycle of one
// read on the cycle before the change (phase 0) or on the change itself
// (phase 1). Every read is also compared with the model at the end of the
// test.
localparam int EDGE_MARGIN = 24;

// First cycle from a cycle on in which the model's RX_IN_USE bit of a slot
// has a value, or -1 within span cycles
function automatic longint model_in_use_change(int slot, bit value, longint from, int span);
  for (longint at = from; at < from + span; at++) begin
    int held, defined;
    held = scw_dpi_rx_in_use(rx_model, at, WINDOW_ENTRY_DELAY, defined);
    if (held[slot] == value) return at;
  end
  return -1;
endfunction

function automatic bit model_entered(int slot, longint after);
  for (longint number = scw_dpi_rx_frames(rx_model) - 1; number >= 0; number--) begin
    int frame_slot, valid, deliver, lock_start, blocks;
    longint closing;
    void'(scw_dpi_rx_frame(rx_model, number, frame_slot, valid, deliver, lock_start, closing,
                           blocks));
    if (closing <= after) break;
    if (valid != 0 && frame_slot == slot) return 1;
  end
  return 0;
endfunction

// Back-to-back reads up to cycle stop_at, one of them with its setup cycle on
// target
task automatic read_across(longint target, longint stop_at, int slot, string what);
  logic [31:0] value;
  bit          landed = 0;
  if (target < 0 || longint'(cycle) + 1 > target) begin
    fail($sformatf("edges: %s not known ahead of cycle %0d", what, cycle));
    return;
  end
  if ((target - longint'(cycle) - 1) % 2 != 0) wait_cycles(1);
  while (longint'(cycle) < stop_at) begin
    bit on_target;
    on_target = longint'(cycle) + 1 == target;
    read_status(value);
    if (on_target) begin
      int held, defined;
      landed = 1;
      held = scw_dpi_rx_in_use(rx_model, target, WINDOW_ENTRY_DELAY, defined);
      $display("edges: %s, read with setup cycle %0d shows RX_IN_USE %b, model bit %0d %0d", what,
               target, value[ST_RX_IN_USE+:2], slot, held[slot]);
      if (!defined[slot]) fail($sformatf("edges: %s, model leaves the bit open", what));
      else if (value[ST_RX_IN_USE+slot] != held[slot])
        fail($sformatf("edges: %s, read with setup cycle %0d shows RX_IN_USE[%0d] %0d, model %0d",
                       what, target, slot, value[ST_RX_IN_USE+slot], held[slot]));
    end
  end
  if (!landed) fail($sformatf("edges: no read with setup cycle %0d", target));
endtask

// The TX path keeps the old slot of a switch in use up to the cycle in which
// word 0 of the new chain leaves, 48 cycles after the frame start T of the
// new chain, and frees it in the next. Reads land on T + 46, T + 48 and
// T + 50 (phase 0) or on T + 47, T + 49 and T + 51 (phase 1). T is the
// cycle in which the TX model commits.
task automatic read_tx_release(int target_slot, int phase);
  longint          commit = -1;
  longint          last_held;
  longint unsigned deadline;
  logic [31:0]     value;
  deadline = cycle + longint'(MAX_LEAD + 2) * WORDS_PER_FRAME;
  while (commit < 0 && cycle < deadline) begin
    int run, slot, pending, countdown, chain_frames;
    @(negedge clk);
    scw_dpi_tx_status(tx_model, longint'(cycle) - 1, run, slot, pending, countdown, chain_frames);
    if (run != 0 && slot == target_slot) commit = longint'(cycle) - 1;
  end
  @(posedge clk);
  if (commit < 0) begin
    fail("edges: no TX commit to the target slot");
    return;
  end
  last_held = commit + TX_WORD0_DELAY;
  if ((last_held - longint'(tx_first_word)) % WORDS_PER_FRAME != 0)
    fail($sformatf("edges: TX commit in cycle %0d is not 48 cycles before a frame's word 0", commit));
  for (longint setup = last_held - 2 + phase; setup <= last_held + 2 + phase; setup += 2) begin
    bit held;
    int model_in_use;
    read_status_at(setup, value);
    held = setup <= last_held;
    model_in_use = scw_dpi_tx_in_use(tx_model, setup);
    $display("edges: TX commit in cycle %0d, read with setup cycle %0d (T + %0d) shows TX_IN_USE %b, old slot expected %0d, model %b",
             commit, setup, setup - commit, value[ST_TX_IN_USE+:2], held, 2'(model_in_use));
    if (value[ST_TX_IN_USE+1-target_slot] !== held || value[ST_TX_IN_USE+target_slot] !== 1'b1)
      fail($sformatf("edges: read with setup cycle %0d, %0d after the TX commit, shows TX_IN_USE %b",
                     setup, setup - commit, value[ST_TX_IN_USE+:2]));
    if (2'(model_in_use) !== value[ST_TX_IN_USE+:2])
      fail($sformatf("edges: TX model has TX_IN_USE %b in cycle %0d, the read %b",
                     2'(model_in_use), setup, value[ST_TX_IN_USE+:2]));
  end
endtask

task automatic test_status_edges();
  int          phase = 0;
  int          lead = 8;
  int          target_slot;
  longint      claim, release_cycle, start;
  longint      deadline;
  logic [31:0] value;
  void'($value$plusargs("phase=%d", phase));
  void'($value$plusargs("lead=%d", lead));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);

  // First claim after lock
  deadline = longint'(cycle) + 8 * WORDS_PER_FRAME;
  claim = -1;
  while (claim < 0 && longint'(cycle) < deadline) begin
    read_status(value);
    claim = model_in_use_change(0, 1, longint'(cycle), 2 * WORDS_PER_FRAME);
  end
  read_across(claim - 1 + phase, claim + EDGE_MARGIN, 0, "first claim after lock");

  // Release of the old slot after a switch, by the TX path and then by the
  // receive path
  arm_when_allowed(lead, target_slot);
  start = longint'(cycle);
  read_tx_release(target_slot, phase);
  deadline = start + longint'(lead + 4) * WORDS_PER_FRAME;
  while (!model_entered(target_slot, start) && longint'(cycle) < deadline) read_status(value);
  release_cycle = model_in_use_change(1 - target_slot, 0, longint'(cycle), 8 * WORDS_PER_FRAME);
  read_across(release_cycle - 1 + phase, release_cycle + EDGE_MARGIN, 1 - target_slot,
              "release after the switch");

  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  if (apb.counters[CNT_RX_SWITCHES] != 1)
    fail($sformatf("%0d receive switches counted, 1 made", apb.counters[CNT_RX_SWITCHES]));
endtask

// ============================================================================
// err_irq
// ============================================================================
// Every error bit is raised by its own event. With IRQ_EN holding only that
// bit irq is high, with IRQ_EN zero it is low, and after the write of 1 the
// bit and irq are clear. The receive bits must match the bits that the
// receive model raised over the same step.
localparam logic [31:0] RX_ERR_BITS = 32'((1 << ERR_RX_SLOT_INV) | (1 << ERR_UNANNOUNCED) |
                                          (1 << ERR_UNCORR) | (1 << ERR_LOCK_LOSS));

int model_errors = 0;

task automatic expect_error(int bit_index, string what, logic [31:0] compare = RX_ERR_BITS);
  logic [31:0] data;
  apb.read_ok(REG_ERR, data);
  if (!data[bit_index]) fail($sformatf("ERR bit %0d not set by %s (ERR 0x%03h)", bit_index, what,
                                       data[9:0]));
  model_errors |= scw_dpi_rx_errors(rx_model);
  if ((data & compare) != (32'(model_errors) & compare))
    fail($sformatf("%s: receive error bits 0x%03h, model 0x%03h", what, data & compare,
                   32'(model_errors) & compare));
  apb.write_ok(REG_IRQ_EN, 32'(1 << bit_index));
  wait_cycles(2);
  if (irq !== 1'b1) fail($sformatf("irq low with ERR bit %0d set and enabled", bit_index));
  apb.write_ok(REG_IRQ_EN, 32'h0);
  wait_cycles(2);
  if (irq !== 1'b0) fail($sformatf("irq high with IRQ_EN zero after %s", what));
  apb.write_ok(REG_ERR, 32'h3FF);
  model_errors = 0;
  apb.read_ok(REG_ERR, data);
  if (data[bit_index]) fail($sformatf("ERR bit %0d not cleared by writing 1", bit_index));
  apb.write_ok(REG_IRQ_EN, 32'(1 << bit_index));
  wait_cycles(2);
  if (irq !== 1'b0) fail($sformatf("irq high after ERR bit %0d was cleared", bit_index));
  apb.write_ok(REG_IRQ_EN, 32'h0);
  $display("err: bit %0d raised by %s", bit_index, what);
endtask

// Waits until neither path holds slot
task automatic wait_slot_free(int slot);
  logic [31:0] data;
  int          polls = 0;
  do begin
    read_status(data);
    polls++;
  end while ((data[ST_TX_IN_USE+slot] || data[ST_RX_IN_USE+slot]) && polls < 2000);
  if (polls >= 2000) fail($sformatf("slot %0d never released", slot));
endtask

task automatic test_err_irq();
  logic [31:0] data;
  bit          err;
  int          cause;

  bring_up(arg_prof, -1.0, N_PROC);
  start_injection(arg_prof, 0);
  line.gen_clients = 0;
  apb.write_ok(REG_ERR, 32'h3FF);
  void'(scw_dpi_rx_errors(rx_model));

  // Register-side events
  apb.apb_read(16'h001C, data, err);
  if (!err) fail("read of an unlisted address accepted");
  expect_error(ERR_ADDR, "an unlisted address");

  apb.scw_set_iters(0, err);
  if (!err) fail("ITERS 0 accepted");
  expect_error(ERR_ITER_RANGE, "ITERS 0");

  void'(scw_dpi_prof_reference(PROF_WORK, RATE_7_8, Z));
  scw_dpi_prof_clear(PROF_WORK, 5);
  apb.scw_prof_load(1, PROF_WORK, cause);
  if (cause != scw_dpi_prof_cause(PROF_WORK, Z)) fail($sformatf("illegal load gave cause %0d", cause));
  if (tx_model >= 0) scw_dpi_tx_set_slot(tx_model, 1, PROF_WORK, 0);
  scw_dpi_rx_set_slot(rx_model, 1, PROF_WORK, 0);
  expect_error(ERR_PROF_ILLEGAL, "an illegal load");

  if (TX_PATH != 0) begin
    apb.ctrl_write(1, 0, 1, 0, 0);
    wait_cycles(20);
    read_status(data);
    if (data[ST_TX_RUN]) fail("TX path runs under an invalid slot");
    apb.ctrl_write(0, 0, 0, 0, 0);
    expect_error(ERR_TX_SLOT_INV, "a TX start under an invalid slot");
  end
  load_slot(1, partner_prof(arg_prof));

  if (TX_PATH != 0) begin
    apb.ctrl_write(1, 0, 0, 0, 0);
    wait_cycles(100);
    apb.apb_write(apb.entry_addr(0, 0, 0, 0), 32'h0, err);
    if (!err) fail("write to the slot in TX use accepted");
    expect_error(ERR_SLOT_IN_USE, "a write to the slot in use");
  end else begin
    apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 1), err);
    if (err) fail("load of an idle slot refused");
    apb.apb_write(apb.entry_addr(1, 0, 0, 0), 32'h0, err);
    if (!err) fail("write during a load accepted");
    wait_cycles(40);
    expect_error(ERR_SLOT_IN_USE, "a write during a load");
  end

  apb.scw_prof_arm(1, 3, err);
  if (!err) fail("arm with lead 3 accepted");
  expect_error(ERR_ARM_REFUSED, "an arm with lead 3");

  // Receive-side events on the far end's stream
  apb.ctrl_write(ctrl_q[CTRL_TX_EN], 1, 0, 0, 0);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_frames(3);
  apb.write_ok(REG_ERR, 32'h3FF);
  model_errors = 0;
  void'(scw_dpi_rx_errors(rx_model));

  line.burst_ebn0  = -4.0;
  line.burst_kind  = BURST_NOISE;
  line.burst_words = 3 * NUM_PHASES;
  line.burst_tag   = (line.gen_cycle / WORDS_PER_FRAME + 1) * WORDS_PER_FRAME + 2 * NUM_PHASES;
  wait_frames(2 + N_PROC / 3 + 4);
  expect_error(ERR_UNCORR, "a heavy-noise burst");

  generator_restart(1);
  wait_frames(N_PROC / 3 + 5);
  expect_error(ERR_UNANNOUNCED, "a chain under slot 1 with no announcement");

  // Slot 0 is freed by both paths, written, and then named by the line
  apb.ctrl_write(0, 1, 0, 0, 0);
  wait_slot_free(0);
  apb.write_ok(apb.entry_addr(0, 0, 0, 0), 32'(tb_prof_entry(arg_prof, 0, 0, 0)));
  if (tx_model >= 0) scw_dpi_tx_set_slot(tx_model, 0, arg_prof, 0);
  scw_dpi_rx_set_slot(rx_model, 0, arg_prof, 0);
  apb.write_ok(REG_ERR, 32'h3FF);
  model_errors = 0;
  void'(scw_dpi_rx_errors(rx_model));
  generator_restart(0);
  wait_frames(4);
  apb.write_ok(REG_PROF_CMD, 32'(1 << PCMD_LOAD));
  wait_cycles(40);
  apb.read_ok(REG_PROF_STATUS, data);
  if (!data[PST_VALID]) fail("slot 0 not valid after its reload");
  scw_dpi_rx_set_slot(rx_model, 0, arg_prof, 1);
  if (tx_model >= 0) scw_dpi_tx_set_slot(tx_model, 0, arg_prof, 1);
  wait_frames(2);
  expect_error(ERR_RX_SLOT_INV, "frames under an invalid slot");

  wait_frames(4);
  read_status(data);
  if (!data[ST_RX_LOCK]) fail("lock lost before the gap");
  line.burst_kind  = BURST_GAP;
  line.burst_words = 5 * WORDS_PER_FRAME;
  line.burst_tag   = line.gen_cycle + 2;
  wait_status(ST_RX_LOCK, 0, 7);
  wait_frames(1);
  // ERR takes its strobes per byte, so a write without pstrb[1] leaves
  // LOCK_LOSS set
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_LOCK_LOSS]) fail("ERR.LOCK_LOSS not set after the lock dropped");
  apb.apb_write(REG_ERR, 32'(1 << ERR_LOCK_LOSS), err, 4'b1101);
  if (err) fail("ERR write without pstrb[1] gave pslverr");
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_LOCK_LOSS]) fail("ERR.LOCK_LOSS cleared by a write without pstrb[1]");
  $display("err: LOCK_LOSS kept by a write of 1 with pstrb 1101");

  // Positions of the gap that leave before the lock drops follow the
  // design's latency, so UNCORR is not compared here.
  expect_error(ERR_LOCK_LOSS, "an input gap of five frames", RX_ERR_BITS & ~32'(1 << ERR_UNCORR));

  apb.write_ok(REG_IRQ_EN, 32'h3FF);
  wait_cycles(2);
  apb.read_ok(REG_ERR, data);
  if ((irq === 1'b1) != (data[9:0] != 0))
    fail($sformatf("irq %0d with ERR 0x%03h and every bit enabled", irq, data[9:0]));
  apb.write_ok(REG_IRQ_EN, 32'h0);
  check_scoreboard(arg_prof);
endtask

// ============================================================================
// noise_burst and llr_minus32
// ============================================================================
// Heavy-noise bursts of the model's channel, one over positions 2 to 4 of a
// frame and one over a whole frame. The whole-frame burst erases the
// overhead, so the blocks that its decoded map misses may go once.
task automatic test_noise_burst();
  int  minus32 = 0;
  real burst_ebn0 = -2.0;
  int  short_words = 3 * NUM_PHASES;
  longint uncorr_before;
  void'($value$plusargs("minus32=%d", minus32));
  void'($value$plusargs("burst_ebn0=%f", burst_ebn0));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  if (minus32 != 0) scw_dpi_chan_minus32(chan, 1);
  start_loopback(arg_prof, arg_load);
  wait (tx_running);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  apb.scw_status();
  uncorr_before = longint'(apb.counters[CNT_UNCORR_POS]);

  line.burst_ebn0  = burst_ebn0;
  line.burst_kind  = BURST_NOISE;
  line.burst_words = short_words;
  line.burst_tag   = longint'(frame_start_after(tx_first_word, cycle + 2 * WORDS_PER_FRAME)) +
      2 * NUM_PHASES;
  wait (line.bursts == 1);
  wait_frames(N_PROC / 3 + 6);

  sb.allow_gap();
  line.burst_words = WORDS_PER_FRAME;
  line.burst_tag   = longint'(frame_start_after(tx_first_word, cycle + 2 * WORDS_PER_FRAME));
  wait (line.bursts == 2);
  wait_frames(N_PROC / 3 + 6);
  drain();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  $display("burst: UNCORR_POS %0d to %0d, %0d blocks marked", uncorr_before,
           apb.counters[CNT_UNCORR_POS], sink.marked);
  if (longint'(apb.counters[CNT_UNCORR_POS]) <= uncorr_before) fail("UNCORR_POS did not move");
  if (sink.marked == 0) fail("no block marked after two heavy-noise bursts");
endtask

// A clean line sends every bit 1 as -32 when minus32 is set
task automatic test_llr_minus32();
  bring_up(arg_prof, arg_ebn0, arg_iters);
  scw_dpi_chan_minus32(chan, 1);
  start_loopback(arg_prof, arg_load);
  wait_frames(arg_frames);
  drain();
  check_tx_figures();
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
endtask

// ============================================================================
// switch_leads
// ============================================================================
task automatic test_switch_leads();
  int first = MIN_LEAD + 2;
  int last = MAX_LEAD;
  int made = 0;
  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("last=%d", last));
  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  for (int lead = first; lead <= last; lead++) begin
    int target;
    arm_when_allowed(lead, target);
    wait_tx_slot(target, lead + 2);
    made++;
  end
  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  if (apb.counters[CNT_RX_SWITCHES] != made)
    fail($sformatf("%0d receive switches counted, %0d made", apb.counters[CNT_RX_SWITCHES], made));
  if (apb.counters[CNT_UNANNOUNCED] != 0) fail("switch counted as unannounced");
endtask

// ============================================================================
// switch_dec_change
// ============================================================================
// ITERS and OFFSET change twice during a switch: while the TX path counts
// down, and while the receive vote holds the arm. Between the steps the
// first histogram bins are read after a snapshot about once per slot, so
// that the row block of a difference from the model can be told from its
// cycle.
task automatic sample_histogram(int frames);
  longint unsigned stop_at;
  logic [31:0]     data;
  stop_at = cycle + longint'(frames) * WORDS_PER_FRAME;
  while (cycle < stop_at) begin
    apb.write_ok(REG_SNAP, 32'(1 << SNAP_TAKE));
    for (int bin = 0; bin < 3 && bin <= N_PROC; bin++)
      apb.read_ok(REG_HIST_BASE + 16'(4 * bin), data);
  end
endtask

task automatic test_switch_dec_change();
  int          target;
  bit          err;
  logic [31:0] data;
  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  arm_when_allowed(12, target);
  sample_histogram(1);
  read_status(data);
  if (!data[ST_TX_PENDING]) fail("no switch pending for the first change");
  apb.scw_set_iters(N_PROC - 4 > 0 ? N_PROC - 4 : 1, err);
  if (err) fail("ITERS change refused during a pending switch");
  apb.scw_set_offset(2);
  wait_status(ST_RX_ARMED, 1, 14);
  apb.scw_set_iters(N_PROC - 2 > 0 ? N_PROC - 2 : 1, err);
  if (err) fail("ITERS change refused while the receive path is armed");
  apb.scw_set_offset(0);
  read_status(data);
  if (!data[ST_RX_ARMED] || data[ST_RX_SLOT] == target[0])
    fail($sformatf("second change not made while armed: STATUS 0x%08h", data));
  wait_tx_slot(target, 14);
  sample_histogram(2 * N_PROC / 3 + 4);
  apb.scw_set_offset(1);
  apb.scw_set_iters(N_PROC, err);
  sample_histogram(4);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  if (apb.counters[CNT_RX_SWITCHES] != 1)
    fail($sformatf("%0d receive switches counted, 1 made", apb.counters[CNT_RX_SWITCHES]));
endtask

// ============================================================================
// reset_traffic
// ============================================================================
// One reset kind in three path states. After each reset ends, an APB
// transfer has its setup in the first cycle, and the client offers a block
// in that cycle.
function automatic bit taken_at(longint unsigned at);
  foreach (source.take_cycle[i]) if (source.take_cycle[i] == at) return 1;
  return 0;
endfunction

function automatic bit delivered_between(longint unsigned from, longint unsigned to);
  foreach (sink.log[i]) if (sink.log[i].cycle >= from && sink.log[i].cycle <= to) return 1;
  return 0;
endfunction

// Called just after edge e, before a CTRL write whose access is at e + 2.
// One more block is made ready between edges e + 1 and e + 2, so the client
// offers a block in the first cycle after the write, whatever it took
// before. The offer is read back at the falling edge of that cycle.
bit offered_first = 0;

task automatic offer_after_release();
  offered_first = 0;
  fork
    begin
      @(posedge clk);
      @(negedge clk);
      source.backlog++;
      @(posedge clk);
      @(negedge clk);
      offered_first = s_axis_tvalid;
    end
  join_none
endtask

task automatic expect_state(logic [31:0] value, int tx_state, int rx_state, string what);
  int tx_seen, rx_seen;
  tx_seen = !value[ST_TX_RUN] ? 0 : value[ST_TX_PENDING] ? 2 : 1;
  rx_seen = !value[ST_RX_LOCK] ? 0 : value[ST_RX_ARMED] ? 2 : 1;
  if ((tx_state >= 0 && tx_seen != tx_state) || (rx_state >= 0 && rx_seen != rx_state))
    fail($sformatf("%s: STATUS 0x%08h is not the state wanted", what, value));
endtask

task automatic tx_reset_pulse(int tx_state, string what);
  logic [31:0]     data;
  bit              err;
  bit              err_first;
  longint unsigned release_at;
  longint unsigned set_at;
  bit              enabled;
  int              pending_slot;
  logic [1:0]      in_use_before;
  enabled = ctrl_q[CTRL_TX_EN];
  read_status(data);
  expect_state(data, tx_state, -1, what);
  if (tx_state > 0 && data[ST_TX_IN_USE+:2] == 2'b00)
    fail($sformatf("%s: no slot in TX use before the TX reset", what));
  pending_slot = 1 - int'(data[ST_TX_SLOT]);
  in_use_before = data[ST_TX_IN_USE+:2];
  sb.allow_gap();
  apb.ctrl_write(enabled, 1, 0, 1, 0);
  set_at = cycle;

  // No slot in TX use from the first cycle of the reset. The target of a
  // cancelled switch is held by nothing else here, so a write to it in that
  // cycle is taken, and the slot is loaded again with its own value.
  if (tx_state == 2) begin
    longint setup;
    int     held, defined;
    if (in_use_before != 2'b11)
      fail($sformatf("%s: TX_IN_USE %b before the TX reset, both slots wanted", what,
                     in_use_before));
    setup = longint'(cycle) + 1;
    apb.apb_write(apb.entry_addr(pending_slot, 0, 0, 0),
                  32'(tb_prof_entry(slot_id[pending_slot], 0, 0, 0)), err_first);
    if (!err_first) begin
      scw_dpi_tx_set_slot(tx_model, pending_slot, slot_id[pending_slot], 0);
      scw_dpi_rx_set_slot(rx_model, pending_slot, slot_id[pending_slot], 0);
    end
    read_status(data);
    $display("reset: TX reset %s, TX_IN_USE %b before, slot %0d write with setup cycle %0d %s, read with setup cycle %0d shows TX_IN_USE %b RX_IN_USE %b",
             what, in_use_before, pending_slot, setup, err_first ? "refused" : "accepted",
             setup + 2, data[ST_TX_IN_USE+:2], data[ST_RX_IN_USE+:2]);
    if (data[ST_TX_IN_USE+:2] != 2'b00)
      fail($sformatf("%s: TX_IN_USE %b in the third cycle of the TX reset", what,
                     data[ST_TX_IN_USE+:2]));
    apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | pending_slot), err);
    if (err) fail($sformatf("%s: load of slot %0d refused in the TX reset", what, pending_slot));
    do apb.read_ok(REG_PROF_STATUS, data); while (data[PST_BUSY]);
    if (!data[PST_VALID+pending_slot]) fail($sformatf("%s: slot %0d not valid after its reload", what, pending_slot));
    scw_dpi_tx_set_slot(tx_model, pending_slot, slot_id[pending_slot], 1);
    scw_dpi_rx_set_slot(rx_model, pending_slot, slot_id[pending_slot], 1);

    // Judged against the receive model once it has passed the write
    wait_for_cycle(set_at + WINDOW_ENTRY_DELAY + 8);
    held = scw_dpi_rx_in_use(rx_model, setup, WINDOW_ENTRY_DELAY, defined);
    if (!defined[pending_slot])
      fail($sformatf("%s: receive model leaves slot %0d open in cycle %0d", what, pending_slot,
                     setup));
    else if (err_first != held[pending_slot])
      fail($sformatf("%s: slot %0d write in the first cycle of the TX reset %s, receive path holds it %0d",
                     what, pending_slot, err_first ? "refused" : "accepted", held[pending_slot]));
  end else begin
    read_status(data);
    $display("reset: TX reset %s, TX_IN_USE %b before, read with setup cycle %0d shows %b", what,
             in_use_before, set_at + 1, data[ST_TX_IN_USE+:2]);
    if (data[ST_TX_IN_USE+:2] != 2'b00)
      fail($sformatf("%s: TX_IN_USE %b in the first cycle of the TX reset", what,
                     data[ST_TX_IN_USE+:2]));
  end
  wait_for_cycle(set_at + 40);
  offer_after_release();
  apb.ctrl_write(enabled, 1, 0, 0, 0);
  release_at = cycle;
  apb.apb_read(REG_STATUS, data, err);
  if (err) fail($sformatf("%s: STATUS read in the first cycle after the TX reset refused", what));
  if (data[ST_TX_PENDING]) fail($sformatf("%s: switch still pending after the TX reset", what));
  if (data[ST_TX_SLOT]) fail($sformatf("%s: TX path not back on CTRL.TX_SLOT", what));
  wait_cycles(2);
  if (!offered_first) fail($sformatf("%s: no block offered in the first cycle after the TX reset", what));
  if (enabled && !taken_at(release_at + 1))
    fail($sformatf("%s: block offered in the first cycle after the TX reset not taken", what));
  if (!enabled && taken_at(release_at + 1))
    fail($sformatf("%s: block taken with the TX path off", what));
  $display("reset: TX reset %s, released at cycle %0d", what, release_at);
endtask

task automatic rx_reset_pulse(int rx_state, string what);
  logic [31:0]     data;
  bit              err;
  longint unsigned release_at;
  longint unsigned set_at;
  read_status(data);
  expect_state(data, -1, rx_state, what);
  sb.allow_gap();
  apb.ctrl_write(ctrl_q[CTRL_TX_EN], 1, 0, 0, 1);
  set_at = cycle;
  read_status(data);
  $display("reset: RX reset %s, read with setup cycle %0d, the first of the reset, shows RX_IN_USE %b RX_ARMED %0d",
           what, set_at + 1, data[ST_RX_IN_USE+:2], data[ST_RX_ARMED]);
  check_flush_hold(longint'(set_at) + 1, $sformatf("RX reset %s", what));
  wait_for_cycle(set_at + 60);
  offer_after_release();
  apb.ctrl_write(ctrl_q[CTRL_TX_EN], 1, 0, 0, 0);
  release_at = cycle;
  apb.apb_read(REG_STATUS, data, err);
  if (err) fail($sformatf("%s: STATUS read in the first cycle after the RX reset refused", what));
  if (data[ST_RX_LOCK] || data[ST_RX_ARMED] || data[ST_RX_IN_USE+:2] != 0)
    fail($sformatf("%s: STATUS 0x%08h in the first cycle after the RX reset", what, data));
  wait_cycles(2);
  if (!offered_first) fail($sformatf("%s: no block offered in the first cycle after the RX reset", what));
  if (ctrl_q[CTRL_TX_EN] && !taken_at(release_at + 1))
    fail($sformatf("%s: block offered in the first cycle after the RX reset not taken", what));
  if (delivered_between(release_at - 60, release_at + 1))
    fail($sformatf("%s: block delivered in or just after the RX reset", what));
  if (arg_early_stop) begin
    apb.read_ok(REG_DEC, data);
    if (data !== dec_q) fail($sformatf("%s: DEC 0x%08h after the RX reset", what, data));
  end
  $display("reset: RX reset %s, released at cycle %0d", what, release_at);
endtask

task automatic rst_n_pulse(int tx_state, int rx_state, string what);
  logic [31:0] data;
  bit          err;
  read_status(data);
  expect_state(data, tx_state, rx_state, what);
  sb.allow_gap();
  rst_n <= 1'b0;
  wait_cycles(5);
  rst_n <= 1'b1;
  ctrl_q = '0;
  dec_q  = 32'((1 << DEC_OFFSET_LSB) | N_PROC);
  apb.apb_read(REG_ID, data, err);
  if (err || data !== ID_VALUE) fail($sformatf("%s: ID read after rst_n gave 0x%08h", what, data));
  if (taken_at(cycle - 1) || taken_at(cycle - 2))
    fail($sformatf("%s: block taken just after rst_n with the TX path off", what));
  apb.read_ok(REG_PROF_STATUS, data);
  if (data[PST_VALID+:2] != 2'b00) fail($sformatf("%s: slots still valid after rst_n", what));
  if (arg_early_stop) begin
    apb.read_ok(REG_DEC, data);
    if (data !== dec_q) fail($sformatf("%s: DEC 0x%08h after rst_n", what, data));
  end
  $display("reset: rst_n %s at cycle %0d", what, cycle);

  // Fresh models for the block after reset
  tx_running = 0;
  tx_model   = TX_PATH ? scw_dpi_tx_new(Z) : -1;
  renew_rx_model();
  model_q.delete();
  dut_q.delete();
  tb_synd_init(Z);
  load_slot(0, arg_prof);
  load_slot(1, partner_prof(arg_prof));
  set_dec_args(arg_iters);
endtask

task automatic settle_traffic();
  wait_status(ST_RX_LOCK, 1, 10);
  wait_frames(6);
endtask

task automatic test_reset_traffic();
  int target;
  bring_up(arg_prof, arg_ebn0, arg_iters);
  line.mode = MODE_LOOP;
  source_load(arg_load, arg_prof);
  source.enable = 1;

  if (arg_mode == "tx") begin
    apb.ctrl_write(0, 1, 0, 0, 0);
    wait_cycles(50);
    tx_reset_pulse(0, "with the TX path idle");
    apb.ctrl_write(1, 1, 0, 0, 0);
    wait_status(ST_RX_LOCK, 1, 8);
    wait_delivering(8);
    wait_for_cycle(frame_start_after(tx_first_word, cycle) + 30);
    tx_reset_pulse(1, "in mid-frame");
    settle_traffic();
    arm_when_allowed(MAX_LEAD, target);
    wait_frames(2);
    tx_reset_pulse(2, "with a switch pending");
    settle_traffic();
  end else if (arg_mode == "rx") begin
    // Blocks start after the first reset, so that no delivery has begun
    source.enable = 0;
    apb.ctrl_write(1, 1, 0, 0, 0);
    wait_frames(2);
    rx_reset_pulse(0, "in hunt");
    source.enable = 1;
    wait_status(ST_RX_LOCK, 1, 8);
    wait_delivering(8);
    rx_reset_pulse(1, "in lock");
    settle_traffic();
    arm_when_allowed(MAX_LEAD, target);
    wait_status(ST_RX_ARMED, 1, MAX_LEAD);
    rx_reset_pulse(2, "with a switch armed");
    settle_traffic();
  end else begin
    apb.ctrl_write(0, 1, 0, 0, 0);
    wait_cycles(50);
    rst_n_pulse(0, 0, "with both paths idle");
    apb.ctrl_write(1, 1, 0, 0, 0);
    wait_status(ST_RX_LOCK, 1, 8);
    wait_delivering(8);
    rst_n_pulse(1, 1, "in traffic");
    apb.ctrl_write(1, 1, 0, 0, 0);
    wait_status(ST_RX_LOCK, 1, 8);
    wait_frames(4);
    arm_when_allowed(MAX_LEAD, target);
    wait_status(ST_RX_ARMED, 1, MAX_LEAD);
    rst_n_pulse(2, 2, "with a switch pending and armed");
    apb.ctrl_write(1, 1, 0, 0, 0);
    settle_traffic();
  end

  wait_frames(8);
  drain();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
endtask

// ============================================================================
// exit_latency
// ============================================================================
// The far end moves to slot 1, which is not valid here, so the frames after
// its last slot 0 frame enter invalid while lock holds. The blocks of that
// last valid frame must still leave within the latency target. The move is
// an announced switch, whose last frame ends its blocks before position 10,
// or with mode unannounced a restart after a full frame, whose last blocks
// lie in position 10.
task automatic test_exit_latency();
  int          lead = 8;
  longint      arm_cycle;
  int          frame_taken;
  int          last_frame;
  logic [31:0] data;
  latency_t    figures;
  bit          announced;
  announced = arg_mode != "unannounced";

  bring_up(arg_prof, arg_ebn0, arg_iters);
  apb.write_ok(apb.entry_addr(1, 0, 0, 0), 32'(tb_prof_entry(partner_prof(arg_prof), 0, 0, 0)));
  scw_dpi_rx_set_slot(rx_model, 1, partner_prof(arg_prof), 0);
  start_injection(arg_prof, arg_load);
  record_tags = 1;
  apb.ctrl_write(0, 1, 0, 0, 0);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  if (announced) begin
    generator_arm(1, lead, arm_cycle);
    frame_taken = int'((arm_cycle + TX_MAP_LEAD) / WORDS_PER_FRAME) + 1;
    last_frame  = frame_taken + lead - 1;
    @(negedge clk);
    while (line.gen_cycle < longint'(last_frame) * WORDS_PER_FRAME - TX_MAP_LEAD) @(negedge clk);
    line.gen_clients = 0;
    wait_frames(lead + 2 * N_PROC / 3 + 8);
  end else begin
    // Blocks stop at the start of the last frame, so none is framed into
    // the frame that the restart drops
    @(negedge clk);
    last_frame = int'(line.gen_cycle / WORDS_PER_FRAME) + 2;
    while (line.gen_cycle < longint'(last_frame) * WORDS_PER_FRAME - TX_MAP_LEAD) @(negedge clk);
    line.gen_clients = 0;
    while (line.gen_cycle != longint'(last_frame + 1) * WORDS_PER_FRAME) @(negedge clk);
    scw_dpi_tx_reset(line.gen);
    scw_dpi_tx_start(line.gen, longint'(last_frame + 1) * WORDS_PER_FRAME, 1);
    wait_frames(2 * N_PROC / 3 + 8);
  end

  read_status(data);
  if (!data[ST_RX_LOCK]) fail("lock lost on the invalid frames");
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_RX_SLOT_INV]) fail("frames under the invalid slot did not set ERR.RX_SLOT_INV");
  figures = frame_latency(0, line.gen_block_cycle, last_frame + 1, last_frame, announced,
                          arg_prof, partner_prof(arg_prof));
  report_latency("exit", figures);
  if (figures.worst_last < 0) fail("no position of the last valid frame left");
  check_rx_figures(4 * slots_of(arg_prof));
  check_scoreboard(arg_prof);
  if (sb.lost != 0) fail("blocks lost");

  // Every block sent from the first delivery on leaves once and in order,
  // equal to the block sent or marked. Blocks with bits in a termination
  // position of the last valid frame are among them.
  $display("sb: %0d blocks sent, %0d in order and %0d marked in place of the last ones",
           line.gen_seq, sb.next_seq, sb.marked_since);
  if (sb.next_seq + sb.marked_since != line.gen_seq)
    fail($sformatf("sb: %0d blocks sent, delivery ends at block %0d with %0d marked after it",
                   line.gen_seq, sb.next_seq, sb.marked_since));
endtask

// ============================================================================
// iter_sweep
// ============================================================================
// Every iteration count from 1 to N_PROC and back, each held for a number of
// frames under traffic. UNCORR_POS is left to the blocks and markers, which
// are compared with the model one by one, because the snapshot cut differs
// from the model's where positions are uncorrectable.
task automatic test_iter_sweep();
  int hold = 1;
  bit err;
  void'($value$plusargs("hold=%d", hold));
  bring_up(arg_prof, arg_ebn0, N_PROC);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  for (int iters = 1; iters <= N_PROC; iters++) begin
    apb.scw_set_iters(iters, err);
    if (err) fail($sformatf("ITERS %0d refused", iters));
    wait_frames(hold);
  end
  for (int iters = N_PROC - 1; iters >= 1; iters -= 3) begin
    apb.scw_set_iters(iters, err);
    if (err) fail($sformatf("ITERS %0d refused", iters));
    wait_frames(hold);
  end
  apb.scw_set_iters(N_PROC, err);
  wait_frames(4);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_scoreboard(arg_prof);
  check_all_delivered();
  if (sb.lost != 0) fail("blocks lost across the iteration changes");
endtask

// ============================================================================
// perf_switch
// ============================================================================
// Throughput from the decoded-bit counter over a window that holds the
// switch, and latency over every frame of both chains.
task automatic test_perf_switch();
  int              target;
  int              lead = 8;
  longint          dec_start, dec_end;
  longint unsigned cycle_start, cycle_end, accepted_at;
  longint unsigned chain_start;
  int              frame_taken, last_frame;
  real             slots, positions;
  latency_t        figures;
  longint          take[$];

  bring_up(arg_prof, arg_ebn0, N_PROC);
  record_tags = 1;
  start_loopback(arg_prof, arg_load);
  if (arg_load == 0) source.rate_num = 0;
  wait_status(ST_RX_LOCK, 1, 8);

  // The window is full once blocks leave, and only then does the count
  // of positions leaving it measure the throughput
  wait_delivering(8);
  apb.scw_status();
  dec_start   = longint'(apb.counter48(CNT_DEC_LO));
  cycle_start = cycle;

  arm_when_allowed(lead, target);
  accepted_at = cycle;
  chain_start = tx_first_word - TX_MAP_LEAD;
  frame_taken = int'((frame_start_after(chain_start, accepted_at + 1) - chain_start) /
                     WORDS_PER_FRAME);
  last_frame = frame_taken + lead - 1;
  wait_tx_slot(target, lead + 2);
  wait_frames(2 * N_PROC / 3 + 6);

  apb.scw_status();
  dec_end   = longint'(apb.counter48(CNT_DEC_LO));
  cycle_end = cycle;
  slots     = real'(cycle_end - cycle_start) / real'(NUM_PHASES);
  positions = real'(dec_end - dec_start) / real'(POS_BITS);
  $display("perf: %0.4f positions per 6 cycles across the switch (%0.0f positions in %0.1f slots)",
           positions / slots, positions, slots);
  if (positions + 2.0 < slots) fail("perf: below one position per slot across the switch");

  drain();
  foreach (source.take_cycle[i]) take.push_back(longint'(source.take_cycle[i]));
  figures = frame_latency(longint'(tx_first_word), take, int'(tb_synd_count(0)), last_frame, 1,
                          arg_prof, partner_prof(arg_prof));
  report_latency("switch", figures);
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  if (apb.counters[CNT_RX_SWITCHES] != 1)
    fail($sformatf("%0d receive switches counted, 1 made", apb.counters[CNT_RX_SWITCHES]));
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_feature_test(string name, output bit found);
  found = 1;
  case (name)
    "rxonly_e2e":        test_rxonly_e2e();
    "slot_claim":        test_slot_claim();
    "arm_commit":        test_arm_commit();
    "status_fields":     test_status_fields();
    "status_edges":      test_status_edges();
    "err_irq":           test_err_irq();
    "noise_burst":       test_noise_burst();
    "llr_minus32":       test_llr_minus32();
    "switch_leads":      test_switch_leads();
    "switch_dec_change": test_switch_dec_change();
    "reset_traffic":     test_reset_traffic();
    "exit_latency":      test_exit_latency();
    "iter_sweep":        test_iter_sweep();
    "perf_switch":       test_perf_switch();
    default:             found = 0;
  endcase
endtask
