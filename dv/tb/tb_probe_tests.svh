// ============================================================================
// tb_probe_tests.svh : seeded probes of switches, resets and votes
// ============================================================================

// ============================================================================
// Common helpers
// ============================================================================
// Draws come from the generator of the random operations, seeded from +seed
task automatic probe_seed();
  random_state ^= 64'(seed) * 64'hD6E8_FEB8_6659_FD93;
  void'(random_below(1));
endtask

// Cycles from a word on tx_data to the same word at rx_llr
int probe_line_latency = -1;

task automatic probe_measure_line();
  longint tag;
  longint unsigned deadline;
  probe_origin = tx_first_word;
  tag = longint'(probe_origin);
  deadline = cycle + 4 * WORDS_PER_FRAME;
  while (!rx_cycle_of_tag.exists(tag) && cycle < deadline) @(posedge clk);
  if (!rx_cycle_of_tag.exists(tag)) begin
    fail("probe: the first TX word never reached rx_llr");
    return;
  end
  probe_line_latency = int'(longint'(rx_cycle_of_tag[tag]) - tag);
  $display("probe: line latency %0d cycles, bit offset %0d", probe_line_latency,
           line.bit_offset);
endtask

// Word w of TX frame f of the chain that started on tx_data in cycle origin.
// A TX restart moves tx_first_word, so a test keeps the origin of its run.
longint unsigned probe_origin = 0;

function automatic longint probe_tag(int frame, int word);
  return longint'(probe_origin) + longint'(frame) * WORDS_PER_FRAME + word;
endfunction

// Tag cycle of position p of TX frame f, 18 cycles after the closing word of
// the position's aligned word 0, which is the input word after its first
function automatic longint probe_tag_cycle(int frame, int position);
  return probe_tag(frame, 0) + longint'(probe_line_latency) + 1 +
      longint'(NUM_PHASES * position + TAG_DELAY);
endfunction

// EARLY_STOP stays as the test last wrote it
function automatic logic [31:0] dec_value(int iters, int offset);
  return 32'(iters << DEC_ITERS_LSB) | 32'(offset << DEC_OFFSET_LSB) |
      (dec_q & 32'(1 << DEC_EARLY_STOP));
endfunction

function automatic logic [31:0] ctrl_value(bit tx_en, bit rx_en, int tx_slot, bit tx_srst,
                                           bit rx_srst);
  return 32'((32'(tx_en) << CTRL_TX_EN) | (32'(rx_en) << CTRL_RX_EN) |
             (32'(tx_slot) << CTRL_TX_SLOT) | (32'(tx_srst) << CTRL_TX_SRST) |
             (32'(rx_srst) << CTRL_RX_SRST)) | apb.ctrl_keep;
endfunction

// Block slots of TX frame f of a run whose first chain ends with frame
// last_frame, under prof and then under the partner profile
function automatic int probe_frame_slots(int frame, int last_frame);
  if (last_frame < 0 || frame < last_frame) return slots_of(arg_prof);
  if (frame == last_frame)
    return tb_last_slots(rows_of(arg_prof), memory_of(arg_prof), Z);
  return slots_of(partner_prof(arg_prof));
endfunction

// First block of TX frame f and its number of blocks, framed by the rule of
// the Interface Specification (section 3) from the take cycles. After a TX
// reset the chain's first frame starts with block first, the first block
// taken after the reset.
function automatic int probe_frame_seq(int frame, int last_frame, output int blocks,
                                       input int unsigned first = 0);
  int unsigned seq = first;
  blocks = 0;
  for (int f = 0; f <= frame; f++) begin
    longint start;
    int     ready = 0;
    int     slots;
    start = probe_tag(f, 0) - TX_MAP_LEAD;
    slots = probe_frame_slots(f, last_frame);
    while (seq + ready < source.take_cycle.size() &&
           longint'(source.take_cycle[seq+ready]) < start)
      ready++;
    blocks = ready < slots ? ready : slots;
    if (f < frame) seq += blocks;
  end
  return int'(seq);
endfunction

// Model frame whose closing word follows the line word of TX frame f's word 0
function automatic longint probe_model_frame(int frame);
  longint tag;
  tag = probe_tag(frame, 0);
  if (!rx_cycle_of_tag.exists(tag)) return -1;
  for (longint number = 0; number < scw_dpi_rx_frames(rx_model); number++) begin
    longint closing;
    closing = model_closing(number);
    if (closing > longint'(rx_cycle_of_tag[tag]) && closing <= longint'(rx_cycle_of_tag[tag]) + 2)
      return number;
  end
  return -1;
endfunction

// Counters of the whole run against the events seen at the ports, from a
// snapshot that check_counters has just taken after the drain
task automatic probe_check_port_counts();
  if (apb.counters[CNT_TX_BLOCKS] != source.taken)
    fail($sformatf("TX_BLOCKS %0d, %0d blocks taken at s_axis", apb.counters[CNT_TX_BLOCKS],
                   source.taken));
  if (apb.counters[CNT_RX_BLOCKS] != sink.count)
    fail($sformatf("RX_BLOCKS %0d, %0d blocks delivered", apb.counters[CNT_RX_BLOCKS],
                   sink.count));
  if (apb.counters[CNT_RX_MARKED] != sink.marked)
    fail($sformatf("RX_MARKED %0d, %0d blocks delivered marked", apb.counters[CNT_RX_MARKED],
                   sink.marked));
  if (apb.counter48(CNT_DEC_LO) % POS_BITS != 0)
    fail("decoded bits not a whole number of positions");
endtask

// ============================================================================
// Line record
// ============================================================================
// With +line_record=FILE every cycle is written as one line, sampled on the
// falling edge so that the values are those of the next rising edge: cycle,
// receive input taken, rx_valid, line tag of the rx_llr word, tx_valid,
// words taken so far, DEC, tx_data and rx_llr in hex. The model can then
// replay the run with other DEC writes or the same noise on other frames.
int probe_record_fd = 0;

task automatic probe_record_line();
  string path;
  if (!$value$plusargs("line_record=%s", path)) return;
  probe_record_fd = $fopen(path, "w");
  if (probe_record_fd == 0) begin
    fail($sformatf("probe: line record %0s not opened", path));
    return;
  end
  fork
    forever begin
      bit taken;
      @(negedge clk);
      taken = rst_n && rx_model >= 0 && ctrl_q[CTRL_RX_EN] && !ctrl_q[CTRL_RX_SRST];
      $fwrite(probe_record_fd, "%0d %0d %0d %0d %0d %0d %08h %h %h\n", cycle, taken, rx_valid,
              line.rx_tag, tx_valid, rx_words, dec_q, tx_data, rx_llr);
      $fflush(probe_record_fd);
    end
  join_none
endtask

// ============================================================================
// Random steps between arms
// ============================================================================
int probe_iters_low = 4;
int probe_offsets = 0;
int probe_clients = 1;
int probe_dec_writes = 0;

// ITERS written and the access cycle of each write
longint unsigned probe_iters_cycle[$];
int              probe_iters_value[$];

function automatic void probe_note_iters(int iters);
  probe_iters_cycle.push_back(cycle);
  probe_iters_value.push_back(iters);
endfunction

task automatic probe_dec();
  int iters;
  int offset;
  bit err;
  iters  = random_range(probe_iters_low, N_PROC);
  offset = probe_offsets != 0 ? random_range(0, 3) : 1;
  apb.apb_write(REG_DEC, dec_value(iters, offset), err);
  if (err) fail($sformatf("DEC write of ITERS %0d OFFSET %0d refused", iters, offset));
  else probe_note_iters(iters);
  probe_dec_writes++;
  $display("probe: cycle %0d DEC ITERS %0d OFFSET %0d", cycle, iters, offset);
endtask

task automatic probe_client();
  source.burst_on  = 0;
  source.burst_off = 0;
  source.enable    = 1;
  case (random_below(5))
    0: source_load(random_range(300_000, 1_000_000), arg_prof);
    1: source.rate_num = 0;
    2: begin
      source_load(random_range(700_000, 1_000_000), arg_prof);
      source.burst_on  = random_range(1, 3) * WORDS_PER_FRAME;
      source.burst_off = random_range(1, 2) * WORDS_PER_FRAME;
    end
    3: source.enable = 0;
    default: source_load(989_756, arg_prof);
  endcase
  $display("probe: cycle %0d client %0s rate %0d/%0d bursts %0d/%0d", cycle,
           source.enable ? "on" : "paused", source.rate_num, source.rate_den, source.burst_on,
           source.burst_off);
endtask

// An arm that the rules refuse: a lead below 8, the active slot, or the
// target of the pending switch. The monitor judges it with the model.
task automatic probe_refused_arm();
  logic [31:0] data;
  bit          err;
  int          slot;
  int          lead;
  read_status(data);
  slot = int'(data[ST_TX_SLOT]);
  lead = random_range(MIN_LEAD, MAX_LEAD);
  case (random_below(3))
    0: begin
      lead = random_range(0, MIN_LEAD - 1);
      slot = 1 - slot;
    end
    1: ;
    default: if (data[ST_TX_PENDING]) slot = 1 - slot;
  endcase
  if (slot != int'(data[ST_TX_SLOT]) && lead >= MIN_LEAD && !data[ST_TX_PENDING]) return;
  apb.scw_prof_arm(slot, lead, err);
  if (!err) fail($sformatf("arm of slot %0d lead %0d accepted at cycle %0d", slot, lead, cycle));
endtask

task automatic probe_step();
  logic [31:0] data;
  case (random_below(8))
    0, 1: probe_dec();
    2: if (probe_clients != 0) probe_client();
    3: apb.scw_status();
    4: probe_refused_arm();
    5: read_status(data);
    default: wait_cycles(random_range(NUM_PHASES, WORDS_PER_FRAME));
  endcase
endtask

task automatic probe_steps_until(longint unsigned stop_at);
  while (cycle + 2 * WORDS_PER_FRAME < stop_at) begin
    probe_step();
    wait_cycles(random_range(1, WORDS_PER_FRAME / 2));
  end
endtask

// ============================================================================
// Error-free check above an iteration floor
// ============================================================================
// Lowest ITERS in force from the tag cycle of position 0 of TX frame f to
// that of position 3 of frame f+1, which takes in the row blocks that judge
// the frame's last positions under memory 3. Eight cycles either side
// cover the conversion of a write cycle into an input word.
function automatic int probe_lowest_iters(int frame, int first_iters);
  longint first;
  longint last;
  int     lowest;
  int     current;
  first = probe_tag_cycle(frame, 0) - 8;
  last = probe_tag_cycle(frame + 1, 3) + 8;
  current = first_iters;
  lowest = N_PROC;
  foreach (probe_iters_cycle[i]) begin
    if (longint'(probe_iters_cycle[i]) > last) break;
    if (longint'(probe_iters_cycle[i]) >= first && current < lowest) lowest = current;
    current = probe_iters_value[i];
  end
  return current < lowest ? current : lowest;
endfunction

// TX frame whose word 0 starts model frame number, or -1
function automatic int probe_tx_frame(longint number, int frames);
  for (int f = 0; f < frames; f++) if (probe_model_frame(f) == number) return f;
  return -1;
endfunction

// At 6.0 dB under the rate 7/8 memory-3 profile the model marks blocks at
// ITERS 4 on the same channel noise with no switch at all, and is clean from
// ITERS 5 on, so ITERS below the floor can make marks that no switch caused.
// The floor keeps one count of margin above that. Such marks are listed and
// left to the model comparison. Every other mark and every lost block fails.
task automatic probe_check_error_free(int floor, int first_iters);
  int excused = 0;
  int held = 0;
  int frames;
  if (sb.lost != 0) fail("rx: blocks lost in an error-free run");
  frames = int'(tb_synd_count(0)) + 4;
  foreach (marked_frames[i]) begin
    int frame;
    int lowest;
    frame = probe_tx_frame(marked_frames[i], frames);
    lowest = frame < 0 ? N_PROC : probe_lowest_iters(frame, first_iters);
    if (frame >= 0 && lowest < floor) begin
      excused++;
      $display("probe: block marked in TX frame %0d, decoded down to ITERS %0d, below the floor %0d",
               frame, lowest, floor);
    end else begin
      held++;
      $display("probe: block marked in model frame %0d (TX frame %0d) at ITERS %0d or more",
               marked_frames[i], frame, floor);
    end
  end
  if (held != 0) fail($sformatf("rx: %0d blocks marked in an error-free run", held));
  if (excused + held != sb.marked)
    fail($sformatf("rx: %0d marked blocks in the scoreboard, %0d from the model", sb.marked,
                   excused + held));
endtask

// ============================================================================
// probe_chain
// ============================================================================
// A chain of switches between the two slots, which hold profiles of both
// memories. Each lead is drawn from 8 to 15, and each arm lands at the chain
// limit of the memory being ended or up to three frames later, after an arm
// one frame short of it that must be refused. DEC writes, client load
// changes, snapshots and refused arms fall between the arms. With +edge=1
// ITERS is moved twice around every chain boundary, each write placed within
// two cycles of the tag cycle of a position from the frame before the last
// to position 3 of the new chain. Every block, counter and arm is compared
// with the model, and no block may be lost. The run must be error-free
// where every position was decoded at ITERS of +error_free_iters (6) or more.
task automatic test_probe_chain();
  int switches = 3;
  int error_free = 1;
  int error_free_iters = 6;
  int edge_writes = 0;
  int edge_low = 1;
  int edge_high = 4;
  int offset = 0;
  int made = 0;
  int refused_early = 0;
  void'($value$plusargs("switches=%d", switches));
  void'($value$plusargs("error_free=%d", error_free));
  void'($value$plusargs("error_free_iters=%d", error_free_iters));
  void'($value$plusargs("edge=%d", edge_writes));
  void'($value$plusargs("edge_low=%d", edge_low));
  void'($value$plusargs("edge_high=%d", edge_high));
  void'($value$plusargs("iters_low=%d", probe_iters_low));
  void'($value$plusargs("offsets=%d", probe_offsets));
  void'($value$plusargs("clients=%d", probe_clients));
  probe_seed();
  if ($value$plusargs("offset=%d", offset)) begin
    if (offset < 0) offset = int'(random_below(WORD_BITS));
    line.bit_offset = offset;
  end

  probe_record_line();
  bring_up(arg_prof, arg_ebn0, arg_iters);
  record_tags = 1;
  record_tx_status = 1;
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  probe_measure_line();

  for (int n = 0; n < switches; n++) begin
    logic [31:0]     data;
    int              lead;
    int              extra;
    int              limit;
    int              frames;
    int              target;
    int              first_frame;
    int              last_frame;
    bit              err;
    bit              tried = 0;
    bit              early_taken = 0;
    longint unsigned accepted_at;

    lead  = random_range(MIN_LEAD, MAX_LEAD);
    extra = random_chance(50) ? 0 : random_range(1, 3);

    // Steps until the chain limit, with the arm one frame short of it
    forever begin
      read_status(data);
      limit  = chain_limit(int'(data[ST_TX_SLOT]));
      frames = int'(data[ST_CHAIN_FRAMES+:8]);
      if (!data[ST_TX_PENDING] && frames + lead >= limit + extra) break;
      if (!tried && !data[ST_TX_PENDING] && frames + lead == limit - 1) begin
        tried = 1;
        apb.scw_prof_arm(1 - int'(data[ST_TX_SLOT]), lead, err);
        if (!err) begin
          // A frame start fell between the read and the arm, so the chain
          // reached its limit and the arm stands
          early_taken = 1;
          $display("probe: arm one frame short accepted after a frame start at cycle %0d",
                   cycle);
          break;
        end
        refused_early++;
      end
      if (random_chance(25)) probe_step();
      else wait_cycles(random_range(1, 12));
    end
    target = 1 - int'(data[ST_TX_SLOT]);
    if (!early_taken) begin
      apb.scw_prof_arm(target, lead, err);
      if (err) begin
        fail($sformatf("arm of slot %0d lead %0d refused with %0d chain frames", target, lead,
                       frames));
        continue;
      end
    end
    accepted_at = cycle;
    first_frame = frame_taking_arm(accepted_at);
    last_frame  = first_frame + lead - 1;
    $display("probe: switch %0d to slot %0d (memory %0d to %0d) lead %0d at chain frame %0d, limit %0d, last frame %0d",
             n, target, memory_of(slot_id[1-target]), memory_of(slot_id[target]), lead, frames,
             limit, last_frame);

    // Steps through the countdown, then ITERS around the boundary
    if (edge_writes != 0) begin
      int              first_index;
      int              second_index;
      int              iters;
      longint unsigned first_at;
      longint unsigned second_at;
      first_index = random_range((last_frame - 1) * POS_PER_FRAME,
                                 (last_frame + 1) * POS_PER_FRAME + 3);
      second_index = first_index + random_range(1, 3 * N_PROC + 4);
      first_at = longint'(probe_tag_cycle(first_index / POS_PER_FRAME,
                                          first_index % POS_PER_FRAME)) + random_range(-2, 2);
      second_at = longint'(probe_tag_cycle(second_index / POS_PER_FRAME,
                                           second_index % POS_PER_FRAME)) + random_range(-2, 2);
      probe_steps_until(first_at);
      iters = random_range(edge_low, edge_high);
      write_at(first_at, REG_DEC, dec_value(iters, 1), err);
      if (err) fail("ITERS write at the chain boundary refused");
      else probe_note_iters(iters);
      $display("probe: ITERS %0d written at cycle %0d, tag cycle of frame %0d position %0d, offset %0d",
               iters, first_at, first_index / POS_PER_FRAME, first_index % POS_PER_FRAME,
               longint'(first_at) - probe_tag_cycle(first_index / POS_PER_FRAME,
                                                    first_index % POS_PER_FRAME));
      iters = random_range(probe_iters_low, N_PROC);
      write_at(second_at, REG_DEC, dec_value(iters, 1), err);
      if (err) fail("ITERS write after the chain boundary refused");
      else probe_note_iters(iters);
      $display("probe: ITERS %0d written at cycle %0d, tag cycle of frame %0d position %0d, offset %0d",
               iters, second_at, second_index / POS_PER_FRAME, second_index % POS_PER_FRAME,
               longint'(second_at) - probe_tag_cycle(second_index / POS_PER_FRAME,
                                                     second_index % POS_PER_FRAME));
    end else begin
      probe_steps_until(longint'(probe_tag(last_frame + 1, 0)));
    end
    wait_tx_slot(target, lead + 2);
    made++;
  end

  source.burst_on  = 0;
  source.burst_off = 0;
  source.enable    = 1;
  source_load(arg_load, arg_prof);
  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_switches(made);
  probe_check_port_counts();
  if (sb.lost != 0) fail("blocks lost in the chain of switches");
  if (error_free != 0) probe_check_error_free(error_free_iters, arg_iters);
  $display("probe: %0d switches, %0d arms one frame short refused, %0d DEC writes, %0d marked",
           made, refused_early, probe_dec_writes, sink.marked);
endtask

// ============================================================================
// probe_reset
// ============================================================================
// A memory-3 chain is ended by a switch with a random lead, and one reset
// (+mode=tx, rx or rst) falls at a random cycle from the frame that takes
// the arm to the frame after the target, half of the time in the last
// frame. A TX reset is placed by its access cycle on the TX frames, an RX
// reset or rst_n by the receive view of the same frames, from the aligner
// input to the client port. Each is held a random time and followed by a
// STATUS read and a client offer in the first cycle after it. Every block is
// compared with the model. The rules of the reset windows that the ports
// show are checked as well (Interface Specification, sections 4.3 and 4.4).
task automatic test_probe_reset();
  int              lead;
  int              target;
  int              first_frame;
  int              last_frame;
  int              frame;
  int              hold;
  int              restart_slot = 0;
  longint unsigned accepted_at;
  longint unsigned point;
  longint unsigned release_at;
  longint          loss_before;
  logic [31:0]     data;
  bit              err;
  int              after = 0;
  void'($value$plusargs("after=%d", after));
  probe_seed();

  bring_up(arg_prof, arg_ebn0, arg_iters);
  record_tags = 1;
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  probe_measure_line();
  apb.scw_status();
  loss_before = longint'(apb.counters[CNT_LOCK_LOSS]);

  lead = random_range(MIN_LEAD, MAX_LEAD);
  arm_when_allowed(lead, target);
  accepted_at = cycle;
  first_frame = frame_taking_arm(accepted_at);
  last_frame  = first_frame + lead - 1;
  frame = random_chance(50) ? last_frame : random_range(first_frame, last_frame + 2);
  if (arg_mode == "tx") begin
    point = probe_tag(frame, 0) - TX_MAP_LEAD + random_range(0, WORDS_PER_FRAME - 1);
    hold  = random_range(1, 2 * WORDS_PER_FRAME);
  end else begin
    point = probe_tag(frame, 0) + probe_line_latency +
        random_range(0, NUM_PHASES * (EXIT_SLOTS + 4) + EXIT_TO_CLIENT + 8);
    hold = arg_mode == "rx" ? random_range(0, 3 * WORDS_PER_FRAME) : random_range(1, 40);
  end
  $display("probe: memory %0d chain, lead %0d, last frame %0d, %0s reset at cycle %0d in frame %0d, held %0d cycles",
           memory_of(arg_prof), lead, last_frame, arg_mode, point, frame, hold);
  if (cycle + 4 > point) point = cycle + 4;

  sb.allow_gap();
  if (arg_mode == "tx") begin
    int first_seq, blocks, lost_early, left_of_h;
    int whole, started;
    restart_slot = int'(random_below(2));
    write_at(point, REG_CTRL, ctrl_value(1, 1, restart_slot, 1, 0), err);
    if (err) fail("CTRL write setting TX_SRST refused");
    wait_cycles(hold);
    offer_after_release();
    apb.ctrl_write(1, 1, restart_slot, 0, 0);
    release_at = cycle;
    apb.apb_read(REG_STATUS, data, err);
    if (err) fail("STATUS read in the first cycle after the TX reset refused");
    if (data[ST_TX_PENDING]) fail("switch still pending after the TX reset");
    wait_cycles(2);
    if (!offered_first) fail("no block offered in the first cycle after the TX reset");
    else if (!taken_at(release_at + 1))
      fail("block offered in the first cycle after the TX reset not taken");

    // Frames L and H of section 4.3 from the first reset cycle, point + 1
    whole = -1;
    started = -1;
    for (int f = 0; f <= last_frame + 3; f++) begin
      if (probe_tag(f, WORDS_PER_FRAME - 1) <= longint'(point)) whole = f;
      if (probe_tag(f, 0) <= longint'(point)) started = f;
    end
    wait_status(ST_RX_LOCK, 1, 12);
    settle_traffic();
    if (after != 0) begin
      int next_target;
      arm_when_allowed(MAX_LEAD, next_target);
      wait_tx_slot(next_target, MAX_LEAD + 2);
    end
    wait_frames(4);
    drain();
    check_tx_figures();
    check_rx_figures(4 * slots_of(arg_prof));
    check_counters();
    check_scoreboard(arg_prof);
    check_all_delivered();
    probe_check_port_counts();

    // With lock lost, no block of H leaves at Z = 40 (block 0 at most at
    // Z = 160) and every block of the frames before H leaves
    if (longint'(apb.counters[CNT_LOCK_LOSS]) > loss_before && N_PROC == 12) begin
      first_seq = probe_frame_seq(started, last_frame, blocks);
      left_of_h = 0;
      for (int b = 0; b < blocks; b++) if (sb.out_cycle.exists(first_seq + b)) left_of_h++;
      $display("probe: L %0d, H %0d with blocks %0d to %0d, %0d of them left", whole, started,
               first_seq, first_seq + blocks - 1, left_of_h);
      if (Z == 40 && left_of_h != 0)
        fail($sformatf("%0d blocks of frame H left after the TX reset, none may", left_of_h));
      if (Z > 40 && (left_of_h > 1 || (left_of_h == 1 && !sb.out_cycle.exists(first_seq))))
        fail("a block of frame H other than block 0 left after the TX reset");
      lost_early = 0;
      for (int seq = int'(sb.startup_lost); seq < first_seq; seq++)
        if (sb.sent.exists(seq) && !sb.out_cycle.exists(seq)) lost_early++;
      if (lost_early != 0)
        fail($sformatf("%0d blocks of the frames before H did not leave", lost_early));
    end else begin
      $display("probe: lock held through the TX reset, so the rules of lost lock do not apply");
    end
  end else if (arg_mode == "rx") begin
    int first_entry;
    int wrong = 0;
    int missing = 0;
    int last_sent_frame;
    write_at(point, REG_CTRL, ctrl_value(1, 1, 0, 0, 1), err);
    if (err) fail("CTRL write setting RX_SRST refused");
    wait_cycles(hold);
    offer_after_release();
    apb.ctrl_write(1, 1, 0, 0, 0);
    release_at = cycle;
    apb.apb_read(REG_STATUS, data, err);
    if (err) fail("STATUS read in the first cycle after the RX reset refused");
    if (data[ST_RX_LOCK] || data[ST_RX_ARMED] || data[ST_RX_IN_USE+:2] != 0)
      fail($sformatf("STATUS 0x%08h in the first cycle after the RX reset", data));
    wait_cycles(2);
    if (!offered_first) fail("no block offered in the first cycle after the RX reset");
    else if (!taken_at(release_at + 1))
      fail("block offered in the first cycle after the RX reset not taken");
    settle_traffic();
    if (after != 0) begin
      int next_target;
      arm_when_allowed(MAX_LEAD, next_target);
      wait_tx_slot(next_target, MAX_LEAD + 2);
    end
    wait_frames(4);
    drain();
    check_tx_figures();
    check_rx_figures(4 * slots_of(arg_prof));
    check_counters();
    check_scoreboard(arg_prof);
    check_all_delivered();
    probe_check_port_counts();

    // Rules 1 to 3 of section 4.4 on a clean lock after the reset: a block
    // that leaves in or after the reset's first cycle, point + 1, belongs to
    // the fourth frame whose word 0 reaches the aligner after the reset or
    // to a later one, and every block of that fourth frame and later leaves
    // as long as the run has no second switch.
    first_entry = -1;
    last_sent_frame = int'(tb_synd_count(0)) - 1;
    for (int f = 0; f <= last_sent_frame && first_entry < 0; f++)
      if (rx_cycle_of_tag.exists(probe_tag(f, 0)) &&
          rx_cycle_of_tag[probe_tag(f, 0)] >= release_at + 1)
        first_entry = f;
    if (first_entry < 0) fail("no frame reached the aligner after the RX reset");
    else begin
      for (int f = 0; f <= last_sent_frame; f++) begin
        int first_seq, blocks;
        if (after != 0 && f > last_frame + 1) break;
        first_seq = probe_frame_seq(f, last_frame, blocks);
        for (int b = 0; b < blocks; b++) begin
          int unsigned seq;
          seq = first_seq + b;
          if (f < first_entry + LOCK_HITS && sb.out_cycle.exists(seq) &&
              sb.out_cycle[seq] > point) begin
            wrong++;
            if (wrong <= 4)
              fail($sformatf("block %0d of frame %0d left in cycle %0d after the RX reset",
                             seq, f, sb.out_cycle[seq]));
          end
          if (f >= first_entry + LOCK_HITS && sb.sent.exists(seq) && !sb.out_cycle.exists(seq))
            missing++;
        end
      end
      $display("probe: first frame after the RX reset %0d, %0d late blocks, %0d missing",
               first_entry, wrong, missing);
      if (missing != 0)
        fail($sformatf("%0d blocks from the frame after the priming frame on did not leave",
                       missing));
    end
  end else begin
    wait_for_cycle(point);
    rst_n <= 1'b0;
    wait_cycles(hold);
    rst_n <= 1'b1;
    ctrl_q = '0;
    dec_q  = 32'((1 << DEC_OFFSET_LSB) | N_PROC);
    apb.apb_read(REG_ID, data, err);
    if (err || data !== ID_VALUE) fail($sformatf("ID read after rst_n gave 0x%08h", data));
    apb.read_ok(REG_STATUS, data);
    if (data[ST_TX_RUN] || data[ST_TX_PENDING] || data[ST_RX_LOCK] || data[ST_RX_ARMED] ||
        data[ST_SLOT_VALID+:2] != 0)
      fail($sformatf("STATUS 0x%08h after rst_n", data));
    if (taken_at(cycle - 1) || taken_at(cycle - 2)) fail("block taken just after rst_n");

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
    apb.ctrl_write(1, 1, 0, 0, 0);
    settle_traffic();
    if (after != 0) begin
      int next_target;
      arm_when_allowed(MAX_LEAD, next_target);
      wait_tx_slot(next_target, MAX_LEAD + 2);
    end
    wait_frames(4);
    drain();
    check_tx_figures();
    check_rx_figures(4 * slots_of(arg_prof));
    check_counters();
    check_scoreboard(arg_prof);
    check_all_delivered();
  end
  $display("probe: RX_SWITCHES %0d, UNANNOUNCED %0d, LOCK_LOSS %0d, %0d lost in the reset window",
           apb.counters[CNT_RX_SWITCHES], apb.counters[CNT_UNANNOUNCED],
           apb.counters[CNT_LOCK_LOSS], sb.lost_allowed - sb.startup_lost);
endtask

// ============================================================================
// probe_lost_announce
// ============================================================================
// The overhead of some announcing frames is lost to zero LLRs over words 1
// to 11, positions 0 and 1 less the word that holds the alignment word, so
// that lock holds and the frame's overhead is not trusted. Bit c of +lost
// drops the announcement with countdown c, and a negative value draws the
// set. With +target_aw=1 the alignment word of the target frame T is erased
// as well, so that T takes its slot from the arm alone. The third trusted
// announcement, with countdown c, arms in time for rules 1 and 5 when c is
// 5 or more, for rule 1 alone when c is 4, and too late otherwise (Functional
// Specification, section 5.5). The chain start is then counted as
// unannounced, and with T's alignment word erased too, T enters under the
// old slot and T+1 starts the chain. One switch is counted in every case.
// An arm in time for rule 1 alone with T's alignment word erased leaves the
// termination positions of T-1 entered as data, so T-1 may hold markers.
task automatic test_probe_lost_announce();
  int              lead = -1;
  int              lost = -1;
  int              target_aw = 0;
  int              target;
  int              first_frame;
  int              target_frame;
  int              trusted = 0;
  int              third = 0;
  int              expect_unannounced;
  int              other_marks = 0;
  longint unsigned accepted_at;
  longint          allowed[$];
  void'($value$plusargs("lead=%d", lead));
  void'($value$plusargs("lost=%d", lost));
  void'($value$plusargs("target_aw=%d", target_aw));
  probe_seed();
  if (lead < 0) lead = random_range(MIN_LEAD, MAX_LEAD);
  if (lost < 0) begin
    lost = 0;
    for (int c = 1; c <= lead; c++) if (random_chance(40)) lost |= 1 << c;
  end
  if (target_aw < 0) target_aw = int'(random_below(2));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  record_tags = 1;
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  probe_measure_line();

  arm_when_allowed(lead, target);
  accepted_at  = cycle;
  first_frame  = frame_taking_arm(accepted_at);
  target_frame = first_frame + lead;
  for (int c = lead; c >= 1; c--) begin
    int frame;
    frame = first_frame + lead - c;
    if (lost[c]) begin
      line.add_erasure(probe_tag(frame, 1), 2 * NUM_PHASES - 1, WORD_BITS, 0);
    end else begin
      trusted++;
      if (trusted == 3) third = c;
    end
  end
  if (target_aw != 0) line.add_erasure(probe_tag(target_frame, 0), 1, AW_BITS, 0);
  expect_unannounced = third >= 4 ? 0 : 1;
  if (expect_unannounced != 0 && target_aw != 0) sb.allow_gap();
  $display("probe: memory %0d lead %0d, announcements lost 0x%04h, third trusted countdown %0d, target AW %0s",
           memory_of(arg_prof), lead, lost, third, target_aw != 0 ? "erased" : "kept");

  wait_tx_slot(target, lead + 2);
  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  probe_check_port_counts();
  if (apb.counters[CNT_RX_SWITCHES] != 1)
    fail($sformatf("%0d receive switches counted, 1 made", apb.counters[CNT_RX_SWITCHES]));
  if (apb.counters[CNT_UNANNOUNCED] != expect_unannounced)
    fail($sformatf("UNANNOUNCED %0d, %0d expected with the third trusted countdown %0d",
                   apb.counters[CNT_UNANNOUNCED], expect_unannounced, third));

  // Markers fall only in an erased frame or the frame before it, and around
  // T when T enters under the old slot
  for (int c = lead; c >= 1; c--) begin
    longint number;
    if (!lost[c]) continue;
    number = probe_model_frame(first_frame + lead - c);
    if (number < 0) fail($sformatf("frame %0d not found in the model", first_frame + lead - c));
    allowed.push_back(number);
    allowed.push_back(number - 1);
  end
  if (expect_unannounced != 0 && target_aw != 0) begin
    longint number;
    number = probe_model_frame(target_frame);
    for (longint k = -1; k <= 1; k++) allowed.push_back(number + k);
  end
  if (third == 4 && target_aw != 0) allowed.push_back(probe_model_frame(target_frame - 1));
  foreach (marked_frames[i])
    if (!(marked_frames[i] inside {allowed})) begin
      other_marks++;
      $display("probe: block marked in model frame %0d", marked_frames[i]);
    end
  if (other_marks != 0)
    fail($sformatf("%0d blocks marked outside the erased frames and the frames before them",
                   other_marks));
  if (target_aw == 0 || expect_unannounced == 0)
    if (sb.lost != 0) fail("blocks lost");
  $display("probe: %0d blocks marked, UNANNOUNCED %0d, AW_MISS %0d", sink.marked,
           apb.counters[CNT_UNANNOUNCED], apb.counters[CNT_AW_MISS]);
  for (int index = 0; index < scw_dpi_rx_arms(rx_model); index++) begin
    int     slot;
    longint visible;
    void'(scw_dpi_rx_arm(rx_model, index, slot, visible));
    $display("probe: model arm %0d for slot %0d visible after cycle %0d", index, slot, visible);
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_probe_test(string name, output bit found);
  found = 1;
  case (name)
    "probe_chain":         test_probe_chain();
    "probe_reset":         test_probe_reset();
    "probe_lost_announce": test_probe_lost_announce();
    default:               found = 0;
  endcase
endtask
