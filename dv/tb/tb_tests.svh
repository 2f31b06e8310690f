// ============================================================================
// tb_tests.svh : top-level test sequences
// ============================================================================

// ============================================================================
// Common sequences
// ============================================================================
localparam int MODE_IDLE = 0;
localparam int MODE_LOOP = 1;
localparam int MODE_INJECT = 2;

int arg_prof = 0;
int arg_prof2 = -1;
int arg_iters = N_PROC;
int arg_load = 950_000;
int arg_frames = 12;
real arg_ebn0 = -1.0;
string arg_mode = "";
bit arg_early_stop = 0;

// Cycle counts of the Interface Specification that the tests check directly
localparam int TX_WORD0_DELAY  = 48;  // frame start to word 0 on tx_data
localparam int FLUSH_HOLD_LAST = 40;  // last cycle after L or a reset start with flushed slots held
localparam int RX_EN_TAIL      = 5;   // last cycle after an RX_EN clear with blocks or counts

task automatic read_args();
  void'($value$plusargs("prof=%d", arg_prof));
  void'($value$plusargs("prof2=%d", arg_prof2));
  void'($value$plusargs("iters=%d", arg_iters));
  void'($value$plusargs("load=%d", arg_load));
  void'($value$plusargs("frames=%d", arg_frames));
  void'($value$plusargs("ebn0=%f", arg_ebn0));
  void'($value$plusargs("mode=%s", arg_mode));
  void'($value$plusargs("line_delay=%d", line.delay));
  arg_early_stop = $test$plusargs("early_stop=1");
endtask

// The other rate of the same memory
function automatic int other_prof(int id);
  case (id)
    PROF_5_6:    return PROF_7_8;
    PROF_7_8:    return PROF_5_6;
    PROF_5_6_M3: return PROF_7_8_M3;
    default:     return PROF_5_6_M3;
  endcase
endfunction

// Profile of slot 1 beside prof in slot 0, from +prof2 when given
function automatic int partner_prof(int id);
  if (arg_prof2 >= 0 && id == arg_prof) return arg_prof2;
  if (arg_prof2 >= 0 && id == arg_prof2) return arg_prof;
  return other_prof(id);
endfunction

// Reset, models and both reference profiles, slot 0 holding prof
task automatic bring_up(int prof, real ebn0, int iters);
  setup_models(ebn0, prof);
  reset_block();
  load_slot(0, prof);
  load_slot(1, partner_prof(prof));
  set_dec_args(iters);
endtask

// ITERS and EARLY_STOP of the test list, written after each block reset
task automatic set_dec_args(int iters);
  logic [31:0] data;
  bit          err;
  if (iters == N_PROC && !arg_early_stop) return;
  apb.read_ok(REG_DEC, data);
  data[DEC_ITERS_LSB+:ITER_W] = ITER_W'(iters);
  data[DEC_EARLY_STOP] = arg_early_stop;
  apb.apb_write(REG_DEC, data, err);
  if (err) fail($sformatf("DEC 0x%08h refused", data));
endtask

// Loopback with traffic, TX starting under slot 0
task automatic start_loopback(int prof, int unsigned load_ppm);
  line.mode = MODE_LOOP;
  source_load(load_ppm, prof);
  source.enable = 1;
  apb.ctrl_write(1, 1, 0, 0, 0);
endtask

task automatic wait_frames(int frames);
  wait_cycles(longint'(frames) * WORDS_PER_FRAME);
endtask

// Source stops, the line runs on with empty frames until every block is out.
// A full client FIFO needs TX_FIFO_DEPTH / S frames to empty.
task automatic drain();
  source.enable = 0;
  wait (!s_axis_tvalid);
  wait_frames(8 + (TX_FIFO_DEPTH + slots_of(arg_prof) - 1) / slots_of(arg_prof));
endtask

// Corrupt marked blocks at the end of the run may stand for the last ones
function automatic bit delivered_up_to(int unsigned sent);
  return sb.next_seq <= sent && sb.next_seq + sb.marked_since >= sent;
endfunction

task automatic check_all_delivered();
  if (!delivered_up_to(source.next_seq) && !delivered_up_to(line.gen_seq))
    fail($sformatf("sb: %0d blocks sent, delivery stopped at block %0d", sb.num_sent, sb.next_seq));
endtask

task automatic wait_status(int bit_index, bit value, int limit_frames);
  longint unsigned deadline;
  deadline = cycle + longint'(limit_frames) * WORDS_PER_FRAME;
  do begin
    apb.read_ok(REG_STATUS, apb.status);
    if (cycle > deadline) begin
      fail($sformatf("status bit %0d not %0d after %0d frames", bit_index, value, limit_frames));
      return;
    end
  end while (apb.status[bit_index] != value);
endtask

// Deliveries must have started before a disturbance, so that the loss it
// causes is told apart from the start-up loss.
task automatic wait_delivering(int limit_frames);
  longint unsigned deadline;
  deadline = cycle + longint'(limit_frames) * WORDS_PER_FRAME;
  while (!sb.started && cycle < deadline) wait_cycles(WORDS_PER_FRAME);
  if (!sb.started) fail($sformatf("no block delivered after %0d frames", limit_frames));
  wait_frames(2);
endtask

task automatic check_error_free();
  if (sb.marked != 0) fail($sformatf("rx: %0d blocks marked in an error-free run", sb.marked));
  if (sb.lost != 0) fail("rx: blocks lost in an error-free run");
endtask

// ============================================================================
// regs_basic
// ============================================================================
task automatic test_regs_basic();
  logic [31:0] data;
  bit          err;
  int          cause;
  logic [31:0] build;
  logic [15:0] unlisted[6] = '{16'h001C, 16'h0028, 16'h0080, 16'h0800, 16'h3000, 16'hFFFC};

  setup_models(-1.0, PROF_5_6);

  // pready low in reset, checked by the port rules
  rst_n <= 1'b0;
  wait_cycles(6);

  // Access in the first cycle after rst_n rises
  rst_n <= 1'b1;
  ctrl_q = '0;
  dec_q  = 32'((1 << DEC_OFFSET_LSB) | N_PROC);
  apb.apb_read(REG_ID, data, err);
  if (err || data !== ID_VALUE) fail($sformatf("ID after reset is 0x%08h err %0d", data, err));

  // Identity and reset values
  build = 32'(Z) | (32'(N_PROC) << 8) | (32'(TX_PATH) << 12) | (32'(HISTOGRAM) << 13);
  apb.read_ok(REG_BUILD, data);
  if (data !== build) fail($sformatf("BUILD is 0x%08h, expected 0x%08h", data, build));
  apb.read_ok(REG_CTRL, data);
  if (data !== 32'h0) fail($sformatf("CTRL reset value 0x%08h", data));
  apb.read_ok(REG_DEC, data);
  if (data !== dec_q) fail($sformatf("DEC reset value 0x%08h, expected 0x%08h", data, dec_q));
  apb.read_ok(REG_ERR, data);
  if (data !== 32'h0) fail($sformatf("ERR reset value 0x%08h", data));
  apb.read_ok(REG_IRQ_EN, data);
  if (data !== 32'h0) fail($sformatf("IRQ_EN reset value 0x%08h", data));
  apb.read_ok(REG_PROF_STATUS, data);
  if (data[PST_VALID+:2] !== 2'b00 || data[PST_BUSY])
    fail($sformatf("PROF_STATUS reset value 0x%08h", data));
  for (int slot = 0; slot < 2; slot++) begin
    apb.read_ok(apb.slot_base(slot) + SLOT_MEMORY, data);
    if (data !== 32'(MIN_MEMORY)) fail($sformatf("slot %0d MEMORY reset value 0x%08h", slot, data));
    apb.read_ok(apb.slot_base(slot) + SLOT_ROWS, data);
    if (data !== 32'h0) fail($sformatf("slot %0d ROWS reset value 0x%08h", slot, data));
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        for (int c = 0; c < NUM_COLS; c++) begin
          apb.read_ok(apb.entry_addr(slot, m, j, c), data);
          if (data !== 32'h0)
            fail($sformatf("slot %0d entry %0d.%0d.%0d reset value 0x%08h", slot, m, j, c, data));
        end
      end
    end
  end

  // Unlisted addresses and read-only registers
  foreach (unlisted[i]) begin
    logic [15:0] addr;
    addr = unlisted[i];
    apb.apb_read(addr, data, err);
    if (!err) fail($sformatf("read of unlisted 0x%04h gave no pslverr", addr));
    apb.apb_write(addr, 32'hFFFF_FFFF, err);
    if (!err) fail($sformatf("write to unlisted 0x%04h gave no pslverr", addr));
  end
  if (HISTOGRAM == 0) begin
    apb.apb_read(REG_HIST_BASE, data, err);
    if (!err) fail("HIST read without the histogram gave no pslverr");
  end
  apb.apb_write(REG_ID, 32'h0, err);
  if (!err) fail("write to ID gave no pslverr");
  apb.apb_write(REG_STATUS, 32'h0, err);
  if (!err) fail("write to STATUS gave no pslverr");
  apb.read_ok(REG_ID, data);
  if (data !== ID_VALUE) fail("ID changed by a refused write");

  // Sticky ADDR bit, interrupt and W1C
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_ADDR]) fail("ERR.ADDR not set by unlisted accesses");
  if (irq !== 1'b0) fail("irq high with IRQ_EN zero");
  apb.write_ok(REG_IRQ_EN, 32'(1 << ERR_ADDR));
  wait_cycles(1);
  if (irq !== 1'b1) fail("irq low with ERR.ADDR enabled");
  apb.write_ok(REG_ERR, 32'(1 << ERR_ADDR));
  apb.read_ok(REG_ERR, data);
  if (data[ERR_ADDR]) fail("ERR.ADDR not cleared by writing 1");
  wait_cycles(1);
  if (irq !== 1'b0) fail("irq high after ERR cleared");
  apb.write_ok(REG_IRQ_EN, 32'h0);

  // Byte strobes on a read-write register
  apb.write_ok(REG_IRQ_EN, 32'h0000_03FF);
  apb.apb_write(REG_IRQ_EN, 32'h0000_0000, err, 4'b0010);
  apb.read_ok(REG_IRQ_EN, data);
  if (data[9:0] !== 10'h0FF) fail($sformatf("IRQ_EN after a byte 1 write is 0x%08h", data));
  apb.write_ok(REG_IRQ_EN, 32'h0);

  // Iteration range
  apb.scw_set_iters(0, err);
  if (!err) fail("ITERS 0 accepted");
  if (N_PROC < 15) begin
    apb.scw_set_iters(N_PROC + 1, err);
    if (!err) fail("ITERS above N_PROC accepted");
  end
  apb.read_ok(REG_DEC, data);
  if (data !== dec_q) fail($sformatf("DEC changed by a refused write: 0x%08h", data));
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_ITER_RANGE]) fail("ERR.ITER_RANGE not set");

  // Byte strobes on ERR
  apb.apb_read(unlisted[0], data, err);
  if (!err) fail("read of an unlisted address gave no pslverr");
  apb.apb_write(REG_ERR, 32'h0000_03FF, err, 4'b1110);
  if (err) fail("ERR write without pstrb[0] gave pslverr");
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_ADDR] || !data[ERR_ITER_RANGE])
    fail($sformatf("ERR 0x%03h after a write of ones without pstrb[0]", data[9:0]));
  apb.apb_write(REG_ERR, 32'(1 << ERR_ADDR), err, 4'b0001);
  apb.read_ok(REG_ERR, data);
  if (data[ERR_ADDR] || !data[ERR_ITER_RANGE])
    fail($sformatf("ERR 0x%03h after clearing ADDR through pstrb[0] alone", data[9:0]));
  apb.apb_write(REG_ERR, 32'(1 << ERR_ITER_RANGE), err, 4'b0001);
  apb.read_ok(REG_ERR, data);
  if (data[ERR_ADDR] || data[ERR_ITER_RANGE])
    fail($sformatf("ERR 0x%03h after clearing ITER_RANGE through pstrb[0] alone", data[9:0]));
  $display("regs: ERR bits of byte 0 kept by pstrb 1110 and cleared one at a time by pstrb 0001");

  apb.scw_set_iters(1, err);
  if (err) fail("ITERS 1 refused");
  apb.scw_set_offset(3);
  apb.read_ok(REG_DEC, data);
  if (data[3:0] !== 4'd1 || data[9:8] !== 2'd3) fail($sformatf("DEC reads 0x%08h", data));

  // Legal load, then one load of each illegal cause
  load_slot(0, PROF_5_6);
  begin
    int rows_bad[4] = '{2, 5, 0, 7};
    foreach (rows_bad[i]) begin
      void'(scw_dpi_prof_reference(PROF_WORK, RATE_7_8, Z));
      scw_dpi_prof_clear(PROF_WORK, rows_bad[i]);
      check_load(1, scw_dpi_prof_cause(PROF_WORK, Z), "rows");
    end
  end
  // Column 0 with two entries
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_7_8, Z));
  for (int m = 0, removed = 0; m < NUM_MATS; m++) begin
    for (int j = 0; j < MAX_ROWS; j++) begin
      int nz, shift;
      scw_dpi_prof_get(PROF_WORK, m, j, 0, nz, shift);
      if (nz != 0 && removed < 2) begin
        scw_dpi_prof_set(PROF_WORK, m, j, 0, 0, 0);
        removed++;
      end
    end
  end
  check_load(1, scw_dpi_prof_cause(PROF_WORK, Z), "degree");
  // Extra B0 entry in a parity column
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_7_8, Z));
  begin
    int rows = scw_dpi_prof_rows(PROF_WORK);
    scw_dpi_prof_set(PROF_WORK, 0, 0, 23, 1, 1);
    check_load(1, scw_dpi_prof_cause(PROF_WORK, Z), "parity");
    if (rows == 0) fail("no rows");
  end
  // Shift of Z
  void'(scw_dpi_prof_reference(PROF_WORK, RATE_7_8, Z));
  for (int c = 0; c < NUM_COLS; c++) begin
    int nz, shift;
    scw_dpi_prof_get(PROF_WORK, 0, 0, c, nz, shift);
    if (nz != 0) begin
      scw_dpi_prof_set(PROF_WORK, 0, 0, c, 1, Z);
      break;
    end
  end
  check_load(1, scw_dpi_prof_cause(PROF_WORK, Z), "shift");
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_PROF_ILLEGAL]) fail("ERR.PROF_ILLEGAL not set");

  // Command registers read as zero after nonzero writes
  apb.write_ok(REG_ERR, 32'h3FF);
  apb.write_ok(REG_SNAP, 32'(1 << SNAP_TAKE));
  apb.scw_prof_arm(1, MIN_LEAD, err);
  if (!err) fail("arm with the TX path stopped accepted");
  begin
    logic [15:0] commands[3] = '{REG_PROF_CMD, REG_ARM, REG_SNAP};
    foreach (commands[i]) begin
      apb.apb_read(commands[i], data, err);
      if (err || data !== 32'h0)
        fail($sformatf("read of command register 0x%04h gave 0x%08h, pslverr %0d", commands[i],
                       data, err));
    end
  end
  apb.read_ok(REG_ERR, data);
  if (data[ERR_ADDR]) fail("read of a command register set ERR.ADDR");

  // A write to a slot clears its valid bit
  apb.read_ok(REG_PROF_STATUS, data);
  if (!data[PST_VALID]) fail("slot 0 not valid after its load");
  apb.write_ok(apb.entry_addr(0, 0, 0, 0), 32'(tb_prof_entry(PROF_5_6, 0, 0, 0)));
  apb.read_ok(REG_PROF_STATUS, data);
  if (data[PST_VALID]) fail("slot 0 still valid after a slot write");

  // Slot write refused while the TX path runs under it
  if (TX_PATH != 0) begin
    load_slot(0, PROF_5_6);
    apb.ctrl_write(1, 0, 0, 0, 0);
    wait_cycles(200);
    apb.read_ok(REG_STATUS, data);
    if (!data[ST_TX_RUN]) fail("TX_RUN low with the TX path enabled under a valid slot");
    apb.write_ok(REG_ERR, 32'h3FF);
    apb.apb_write(apb.entry_addr(0, 0, 0, 0), 32'h0, err);
    if (!err) fail("write to the slot in TX use accepted");
    apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 0), err);
    if (!err) fail("load of the slot in TX use accepted");
    apb.read_ok(REG_ERR, data);
    if (!data[ERR_SLOT_IN_USE]) fail("ERR.SLOT_IN_USE not set");
    apb.read_ok(REG_PROF_STATUS, data);
    if (!data[PST_VALID]) fail("refused write changed the valid bit");

    // Arm refusals for an invalid slot and for the active slot
    apb.scw_prof_arm(1, 8, err);
    if (!err) fail("arm to an invalid slot accepted");
    apb.scw_prof_arm(0, 8, err);
    if (!err) fail("arm to the active slot accepted");

    // Lead below 8, then a chain that would end before its 20th frame
    load_slot(1, PROF_7_8);
    apb.scw_prof_arm(1, MIN_LEAD - 1, err);
    if (!err) fail("arm with a lead below 8 accepted");
    apb.read_ok(REG_STATUS, data);
    if (int'(data[ST_CHAIN_FRAMES+:8]) + MIN_LEAD < chain_limit(0)) begin
      apb.scw_prof_arm(1, MIN_LEAD, err);
      if (!err) fail("arm ending the chain before its 20th frame accepted");
    end
    apb.read_ok(REG_ERR, data);
    if (!data[ERR_ARM_REFUSED]) fail("ERR.ARM_REFUSED not set");

    // Command with partial strobes is ignored without error
    apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 1), err, 4'b0001);
    if (err) fail("PROF_CMD with partial strobes gave pslverr");
    apb.read_ok(REG_PROF_STATUS, data);
    if (data[PST_BUSY]) fail("PROF_CMD with partial strobes started a load");
    apb.ctrl_write(0, 0, 0, 1, 0);
  end

  // Snapshot words read without error
  apb.scw_status();
  if (HISTOGRAM != 0) begin
    for (int bin = 0; bin <= N_PROC; bin++) begin
      apb.read_ok(REG_HIST_BASE + 16'(4 * bin), data);
    end
  end
  check_scoreboard(arg_prof);
endtask

task automatic check_load(int slot, int expected, string what);
  int cause;
  apb.scw_prof_load(slot, PROF_WORK, cause);
  if (cause != expected)
    fail($sformatf("illegal profile (%s) load cause %0d, model %0d", what, cause, expected));
endtask

// ============================================================================
// tx_single_profile
// ============================================================================
task automatic test_tx_single_profile();
  bring_up(arg_prof, -1.0, N_PROC);
  source_load(arg_load, arg_prof);
  source.enable = 1;
  apb.ctrl_write(1, 0, 0, 0, 0);
  wait_frames(arg_frames + 1);
  source.enable = 0;
  check_tx_figures();
  check_tx_ran(arg_frames);
  check_scoreboard(arg_prof);
endtask

// ============================================================================
// e2e_awgn
// ============================================================================
task automatic test_e2e_awgn();
  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_frames(arg_frames);
  drain();
  check_tx_figures();
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
endtask

// ============================================================================
// align_offsets
// ============================================================================
// A model-made line stream is injected. For each offset the RX path is held
// in reset while the stream moves by the new number of bits.
task automatic test_align_offsets();
  int first = 0;
  int last = WORD_BITS - 1;
  int stride = 1;
  int locked = 0;
  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("last=%d", last));
  void'($value$plusargs("stride=%d", stride));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  line.gen = scw_dpi_tx_new(Z);
  scw_dpi_tx_set_slot(line.gen, 0, arg_prof, 1);
  scw_dpi_tx_set_slot(line.gen, 1, partner_prof(arg_prof), 1);
  scw_dpi_tx_start(line.gen, 0, 0);
  line.set_generator_load(arg_load, slots_of(arg_prof));
  line.mode = MODE_INJECT;
  apb.ctrl_write(0, 1, 0, 0, 1);

  for (int offset = first; offset <= last; offset += stride) begin
    longint gain_before;
    apb.ctrl_write(0, 1, 0, 0, 1);
    line.bit_offset = offset;
    wait_cycles(4);
    sb.allow_gap();
    apb.ctrl_write(0, 1, 0, 0, 0);
    wait_status(ST_RX_LOCK, 1, 6);
    if (apb.status[ST_RX_LOCK]) locked++;
    else $display("align: offset %0d never locked", offset);
    wait_frames(6);
  end
  // The model hands out a frame's blocks once the whole frame is judged, so
  // the stream is drained before the two are compared.
  line.gen_clients = 0;
  wait_frames(12);
  $display("align: %0d of %0d offsets locked", locked, (last - first) / stride + 1);
  if (locked != (last - first) / stride + 1) fail("align: some offsets never locked");
  check_rx_figures((last - first) / stride + 1);
  check_scoreboard(arg_prof);
  check_all_delivered();
endtask

// ============================================================================
// relock
// ============================================================================
task automatic test_relock();
  longint unsigned slip_cycle;
  longint          loss;
  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  // One line bit slips
  slip_cycle = cycle;
  sb.allow_gap();
  line.bit_offset = 1;
  wait_model_loss(8, loss);
  if (loss >= 0) begin
    logic [31:0] value;
    read_status_at(loss + 2, value);
    $display("flush: loss of lock at cycle %0d, read with setup cycle %0d shows RX_IN_USE %b RX_LOCK %0d",
             loss, loss + 2, value[ST_RX_IN_USE+:2], value[ST_RX_LOCK]);
    if (!value[ST_RX_LOCK])
      fail($sformatf("relock: RX_LOCK low at cycle %0d, before LOCK_LOSS counts", loss + 2));
    check_flush_hold(loss, "loss of lock");
  end
  wait_status(ST_RX_LOCK, 0, 8);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_frames(6);
  drain();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  if (apb.counters[CNT_LOCK_LOSS] != 1 || apb.counters[CNT_LOCK_GAIN] != 2)
    fail($sformatf(
         "relock: %0d lock losses and %0d gains, expected 1 and 2",
         apb.counters[CNT_LOCK_LOSS],
         apb.counters[CNT_LOCK_GAIN]
         ));
  check_all_delivered();
  $display("relock: slip at cycle %0d", slip_cycle);
  rx_disable_in_traffic();
endtask

// STATUS read whose setup cycle is setup
task automatic read_status_at(longint setup, output logic [31:0] value);
  value = 'x;
  if (longint'(cycle) + 1 > setup) begin
    fail($sformatf("STATUS read for setup cycle %0d asked for at cycle %0d", setup, cycle));
    return;
  end
  wait_for_cycle(longint'(setup) - 1);
  read_status(value);
  if (longint'(cycle) - 1 != setup)
    fail($sformatf("STATUS read meant for setup cycle %0d came at %0d", setup, cycle - 1));
endtask

// Closing word L of the AW check that drops lock, the cycle in which the
// receive model leaves lock. Its LOCK_LOSS error must fall six cycles later.
localparam int LOCK_COUNT_DELAY = 6;

task automatic wait_model_loss(int limit_frames, output longint loss);
  longint unsigned deadline;
  deadline = cycle + longint'(limit_frames) * WORDS_PER_FRAME;
  loss = -1;
  while (loss < 0 && cycle < deadline) begin
    @(negedge clk);
    if ((scw_dpi_rx_status(rx_model) & 1) == 0) loss = longint'(cycle) - 1;
  end
  @(posedge clk);
  if (loss < 0) begin
    fail($sformatf("model still in lock after %0d frames", limit_frames));
    return;
  end
  if ((scw_dpi_rx_errors_between(rx_model, loss + LOCK_COUNT_DELAY, loss + LOCK_COUNT_DELAY) &
       (1 << ERR_LOCK_LOSS)) == 0)
    fail($sformatf("model left lock at cycle %0d with no LOCK_LOSS error %0d cycles later", loss,
                   LOCK_COUNT_DELAY));
endtask

// Positions flushed by a loss of lock or an RX reset hold their slot up to
// 40 cycles after from at the latest. No claim or arm holds a slot by then,
// so the read in the next cycle must show none in use.
task automatic check_flush_hold(longint from, string what);
  logic [31:0] value;
  read_status_at(from + FLUSH_HOLD_LAST + 1, value);
  $display("flush: %s from cycle %0d, read with setup cycle %0d shows RX_IN_USE %b RX_ARMED %0d",
           what, from, from + FLUSH_HOLD_LAST + 1, value[ST_RX_IN_USE+:2], value[ST_RX_ARMED]);
  if (value[ST_RX_IN_USE+:2] !== 2'b00 || value[ST_RX_ARMED] !== 1'b0)
    fail($sformatf("flush: %s from cycle %0d, STATUS 0x%08h in cycle %0d", what, from, value,
                   from + FLUSH_HOLD_LAST + 1));
endtask

// ============================================================================
// RX_EN cleared in traffic
// ============================================================================
// The receive model does not follow an RX_EN clear, whose last blocks and
// counts may fall anywhere in the five cycles after its access, so this step
// runs last with the model detached and checks the bounds directly. A
// negative access takes the snapshot at once.
task automatic snapshot_words(longint access, output logic [31:0] words[$]);
  logic [31:0] data;
  bit          err;
  words.delete();
  if (access < 0) apb.write_ok(REG_SNAP, 32'(1 << SNAP_TAKE));
  else write_at(access, REG_SNAP, 32'(1 << SNAP_TAKE), err);
  for (int word = 0; word < NUM_CNT_WORDS; word++) begin
    apb.read_ok(REG_CNT_BASE + 16'(4 * word), data);
    words.push_back(data);
  end
  if (HISTOGRAM != 0)
    for (int bin = 0; bin <= N_PROC; bin++) begin
      apb.read_ok(REG_HIST_BASE + 16'(4 * bin), data);
      words.push_back(data);
    end
endtask

task automatic wait_deliveries(int unsigned blocks, int limit_frames);
  int unsigned     start;
  longint unsigned deadline;
  start = sink.count;
  deadline = cycle + longint'(limit_frames) * WORDS_PER_FRAME;
  while (sink.count < start + blocks && cycle < deadline) wait_cycles(NUM_PHASES);
  if (sink.count < start + blocks)
    fail($sformatf("%0d blocks delivered in %0d frames, %0d wanted", sink.count - start,
                   limit_frames, blocks));
endtask

task automatic rx_disable_in_traffic();
  logic [31:0]     at_start[$];
  logic [31:0]     at_tail[$];
  logic [31:0]     at_end[$];
  logic [31:0]     relocked[$];
  logic [31:0]     value;
  longint unsigned access;
  int unsigned     recent = 0;

  // Blocks in flight
  source.enable = 1;
  wait_deliveries(slots_of(arg_prof), 12);
  snapshot_words(-1, at_start);

  // Model detached
  match_blocks();
  note_stops();
  check_stops();
  rx_compare = 0;
  model_q.delete();
  dut_q.delete();
  rx_model = -1;
  sb.allow_gap();

  apb.ctrl_write(1, 0, 0, 0, 0);
  access = cycle;
  snapshot_words(longint'(access) + RX_EN_TAIL + 1, at_tail);
  wait_frames(2);
  read_status(value);
  snapshot_words(-1, at_end);

  // Blocks and counts stop within five cycles, and no lock loss counts
  foreach (sink.log[i])
    if (sink.log[i].cycle + 12 > access && sink.log[i].cycle <= access + RX_EN_TAIL) recent++;
  $display("rx_en: cleared in access cycle %0d, %0d blocks from cycle %0d, last delivery in cycle %0d",
           access, recent, access - 11, sink.last_cycle);
  $display("rx_en: DEC_LO %0d before, %0d in the snapshot of cycle %0d, %0d two frames on",
           at_start[CNT_DEC_LO], at_tail[CNT_DEC_LO], access + RX_EN_TAIL + 1, at_end[CNT_DEC_LO]);
  if (sink.last_cycle > access + RX_EN_TAIL)
    fail($sformatf("rx_en: block delivered in cycle %0d, RX_EN cleared in access cycle %0d",
                   sink.last_cycle, access));
  foreach (at_tail[word]) begin
    string name;
    if (word == CNT_TX_BLOCKS || at_tail[word] === at_end[word]) continue;
    if (word < NUM_CNT_WORDS) name = $sformatf("counter word %0d", word);
    else name = $sformatf("histogram bin %0d", word - NUM_CNT_WORDS);
    fail($sformatf("rx_en: %s moved from %0d to %0d after cycle %0d", name, at_tail[word],
                   at_end[word], access + RX_EN_TAIL));
  end
  if (at_end[CNT_LOCK_LOSS] != at_start[CNT_LOCK_LOSS])
    fail($sformatf("rx_en: LOCK_LOSS %0d after the clear, %0d before", at_end[CNT_LOCK_LOSS],
                   at_start[CNT_LOCK_LOSS]));
  if (value[ST_RX_LOCK] || value[ST_RX_ARMED] || value[ST_RX_IN_USE+:2] != 2'b00)
    fail($sformatf("rx_en: STATUS 0x%08h two frames after the clear", value));

  // Hunt and lock again
  apb.ctrl_write(1, 1, 0, 0, 0);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_deliveries(slots_of(arg_prof), 12);
  drain();
  snapshot_words(-1, relocked);
  $display("rx_en: LOCK_GAIN %0d to %0d, LOCK_LOSS %0d to %0d", at_start[CNT_LOCK_GAIN],
           relocked[CNT_LOCK_GAIN], at_start[CNT_LOCK_LOSS], relocked[CNT_LOCK_LOSS]);
  if (relocked[CNT_LOCK_GAIN] != at_start[CNT_LOCK_GAIN] + 1 ||
      relocked[CNT_LOCK_LOSS] != at_start[CNT_LOCK_LOSS])
    fail("rx_en: lock not regained from hunt once, or a lock loss counted");
  check_scoreboard(arg_prof);
  check_all_delivered();
endtask

// ============================================================================
// zero_burst
// ============================================================================
// The burst starts with word first_word of frame frame of the TX run.
task automatic test_zero_burst();
  int first_word = 0;
  int words = 6;
  int frame = 6;
  int min_marked = 0;
  longint uncorr_before;
  void'($value$plusargs("first_word=%d", first_word));
  void'($value$plusargs("words=%d", words));
  void'($value$plusargs("frame=%d", frame));
  void'($value$plusargs("min_marked=%d", min_marked));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait (tx_running);
  line.burst_tag   = longint'(tx_first_word) + longint'(frame) * WORDS_PER_FRAME + first_word;
  line.burst_kind  = BURST_ZERO;
  line.burst_words = words;
  wait_status(ST_RX_LOCK, 1, 8);
  apb.scw_status();
  uncorr_before = longint'(apb.counters[CNT_UNCORR_POS]);

  wait_frames(frame + 8);
  drain();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  if (!line.burst_done) fail("zero burst never sent");
  if (cycle < line.burst_tag) fail("zero burst came after the end of the test");
  if (longint'(apb.counters[CNT_UNCORR_POS]) <= uncorr_before) fail("UNCORR_POS did not move");
  if (sink.marked < min_marked)
    fail($sformatf("%0d blocks marked after the burst, %0d wanted", sink.marked, min_marked));
  $display("burst: UNCORR_POS %0d to %0d, %0d blocks marked, %0d corrupt and marked",
           uncorr_before, apb.counters[CNT_UNCORR_POS], sink.marked, sb.corrupt_marked);
  check_all_delivered();
endtask

// ============================================================================
// client_rates
// ============================================================================
task automatic test_client_rates();
  int unsigned capacity;
  bring_up(arg_prof, arg_ebn0, arg_iters);
  if (arg_mode == "burst") begin
    source.burst_on  = 3 * WORDS_PER_FRAME;
    source.burst_off = 2 * WORDS_PER_FRAME;
  end
  start_loopback(arg_prof, arg_mode == "full" ? 0 : arg_load);
  if (arg_mode == "full") source.rate_num = 0;
  wait_frames(arg_frames);
  capacity = longint'(tb_synd_count(0)) * slots_of(arg_prof);
  drain();
  check_tx_figures();
  check_rx_figures(arg_frames * slots_of(arg_prof) / 4);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  $display("client: %0d taken, backlog peak %0d, %0d cycles held off", source.taken,
           source.backlog_peak, source.held_cycles);
  if (arg_mode == "rate" && source.backlog_peak > 2)
    fail($sformatf("client: source fell %0d blocks behind its rate", source.backlog_peak));
  if (arg_mode == "full" && source.taken + 2 * slots_of(arg_prof) < capacity)
    fail($sformatf("client: full rate took %0d blocks in %0d slots", source.taken, capacity));
endtask

// ============================================================================
// resets
// ============================================================================
task automatic test_resets();
  logic [31:0] data;
  bit err;
  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  if (arg_mode == "rst") begin
    // Whole block, then an access in the first cycle after rst_n rises
    sb.allow_gap();
    rst_n <= 1'b0;
    source.enable = 0;
    wait_cycles(5);
    rst_n <= 1'b1;
    ctrl_q = '0;
    dec_q  = 32'((1 << DEC_OFFSET_LSB) | N_PROC);
    apb.apb_read(REG_ID, data, err);
    if (err || data !== ID_VALUE) fail($sformatf("ID read after reset gave 0x%08h", data));
    apb.read_ok(REG_PROF_STATUS, data);
    if (data[PST_VALID+:2] != 2'b00) fail("slots still valid after rst_n");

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
    source.enable = 1;
    apb.ctrl_write(1, 1, 0, 0, 0);
  end else if (arg_mode == "tx") begin
    longint unsigned release_cycle;
    int unsigned taken_before;
    sb.allow_gap();
    apb.ctrl_write(1, 1, 0, 1, 0);
    wait_cycles(100);
    apb.ctrl_write(1, 1, 0, 0, 0);
    release_cycle = cycle;
    taken_before  = source.taken;
    wait_cycles(2);
    if (!(release_cycle + 1 inside {source.take_cycle}))
      fail($sformatf(
           "tx: block offered in the first cycle after the TX reset (cycle %0d) not taken, first take at %0d",
           release_cycle + 1,
           first_take_after(
               release_cycle
           )
           ));
  end else begin
    longint unsigned release_cycle;
    sb.allow_gap();
    apb.ctrl_write(1, 1, 0, 0, 1);
    wait_cycles(150);
    apb.ctrl_write(1, 1, 0, 0, 0);
    release_cycle = cycle;
  end

  wait_status(ST_RX_LOCK, 1, 10);
  wait_frames(8);
  drain();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
endtask

function automatic longint first_take_after(longint unsigned after);
  foreach (source.take_cycle[i])
  if (source.take_cycle[i] > after) return longint'(source.take_cycle[i]);
  return -1;
endfunction

// ============================================================================
// switch, switch_min and switch_lost_lock
// ============================================================================
// Arms a switch to the other slot once the chain is long enough for lead,
// by the chain limit of the memory of the active TX slot
task automatic arm_when_allowed(int lead, output int target);
  bit err;
  int limit;
  do begin
    apb.read_ok(REG_STATUS, apb.status);
    limit = chain_limit(int'(apb.status[ST_TX_SLOT]));
  end while (int'(apb.status[ST_CHAIN_FRAMES+:8]) + lead < limit || apb.status[ST_TX_PENDING]);
  target = apb.status[ST_TX_SLOT] ? 0 : 1;
  apb.scw_prof_arm(target, lead, err);
  if (err) fail($sformatf("arm to slot %0d lead %0d refused at cycle %0d", target, lead, cycle));
endtask

task automatic wait_tx_slot(int slot, int limit_frames);
  longint unsigned deadline;
  deadline = cycle + longint'(limit_frames) * WORDS_PER_FRAME;
  do begin
    apb.read_ok(REG_STATUS, apb.status);
    if (cycle > deadline) begin
      fail($sformatf("TX slot not %0d after %0d frames", slot, limit_frames));
      return;
    end
  end while (apb.status[ST_TX_SLOT] != slot[0]);
endtask

task automatic test_switch();
  int target;
  int switches = 1;
  int lead = 8;
  void'($value$plusargs("switches=%d", switches));
  void'($value$plusargs("lead=%d", lead));
  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);

  for (int n = 0; n < switches; n++) begin
    bit err;
    // One frame too early must be refused, then the arm at the limit
    if (arg_mode == "min") begin
      int limit;
      do begin
        apb.read_ok(REG_STATUS, apb.status);
        limit = chain_limit(int'(apb.status[ST_TX_SLOT]));
      end while (int'(apb.status[ST_CHAIN_FRAMES+:8]) + lead < limit - 1 ||
                 apb.status[ST_TX_PENDING]);
      if (int'(apb.status[ST_CHAIN_FRAMES+:8]) + lead == limit - 1) begin
        apb.scw_prof_arm(apb.status[ST_TX_SLOT] ? 0 : 1, lead, err);
        if (!err) fail($sformatf("arm before the chain limit of %0d frames accepted", limit));
      end
    end
    arm_when_allowed(lead, target);
    wait_tx_slot(target, lead + 2);
  end
  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  if (apb.counters[CNT_RX_SWITCHES] != switches)
    fail($sformatf("%0d receive switches counted, %0d made", apb.counters[CNT_RX_SWITCHES], switches
         ));
  if (apb.counters[CNT_UNANNOUNCED] != 0) fail("switch counted as unannounced");
  if (arg_mode == "min")
    $display("client: backlog peak %0d over %0d switches", source.backlog_peak, switches);
  if (arg_mode == "min" && source.backlog_peak > 2 * slots_of(arg_prof))
    fail($sformatf("client: source fell %0d blocks behind", source.backlog_peak));
endtask

// Lock is lost by an input gap during the countdown and found again
task automatic test_switch_lost_lock();
  int target;
  int gap_frames = 5;
  int gap_after = 2;
  void'($value$plusargs("gap_frames=%d", gap_frames));
  void'($value$plusargs("gap_after=%d", gap_after));
  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  arm_when_allowed(8, target);
  wait_frames(gap_after);
  sb.allow_gap();
  line.burst_tag   = longint'(cycle) + 2;
  line.burst_kind  = BURST_GAP;
  line.burst_words = gap_frames * WORDS_PER_FRAME;
  wait_status(ST_RX_LOCK, 0, gap_frames + 2);
  wait_tx_slot(target, 12);
  wait_status(ST_RX_LOCK, 1, gap_frames + 10);
  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(2 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  apb.read_ok(REG_STATUS, apb.status);
  if (apb.status[ST_RX_SLOT] != target[0]) fail("receive path not on the new slot");
endtask

// ============================================================================
// iter_change
// ============================================================================
task automatic test_iter_change();
  bit err;
  int low = 4;
  void'($value$plusargs("low=%d", low));
  bring_up(arg_prof, arg_ebn0, N_PROC);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_frames(5);
  apb.scw_set_iters(low, err);
  if (err) fail("lower iteration count refused");
  wait_frames(4);
  apb.scw_set_iters(N_PROC, err);
  if (err) fail("iteration count raise refused");
  wait_frames(4);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
endtask

// ============================================================================
// smoke_full and perf_full
// ============================================================================
task automatic test_perf();
  longint dec_start, dec_end;
  longint unsigned cycle_start, cycle_end;
  int unsigned blocks_start, blocks_end;
  real positions_per_slot, slots;
  int worst;

  bring_up(arg_prof, arg_ebn0, N_PROC);
  start_loopback(arg_prof, arg_load);
  if (arg_load == 0) source.rate_num = 0;
  wait_status(ST_RX_LOCK, 1, 8);
  wait_frames(5);

  // Throughput from delivered blocks of full frames, with the decoded-bit
  // counter shown beside it. The counter's own value is judged against the
  // model in the end-to-end test.
  apb.scw_status();
  dec_start    = longint'(apb.counter48(CNT_DEC_LO));
  blocks_start = sink.count;
  cycle_start  = cycle;
  wait_frames(arg_frames);
  apb.scw_status();
  dec_end = longint'(apb.counter48(CNT_DEC_LO));
  blocks_end = sink.count;
  cycle_end = cycle;
  slots = real'(cycle_end - cycle_start) / real'(NUM_PHASES);
  positions_per_slot =
      real'(blocks_end - blocks_start) * real'(POS_PER_FRAME) / real'(slots_of(arg_prof)) / slots;
  $display("perf: %0.4f positions per 6 cycles at %0d iterations from delivered blocks",
           positions_per_slot, N_PROC);
  $display("perf: %0.4f positions per 6 cycles from the decoded-bit counter",
           real'(dec_end - dec_start) / real'(POS_BITS) / slots);
  if (positions_per_slot < 0.98) fail("perf: below one position per slot");

  drain();
  worst = latency_worst(arg_prof);
  $display("perf: latency %0d cycles, limit 360", worst);
  if (worst < 0) fail("perf: no latency measured");
  if (worst > 360) fail("perf: latency above 360 cycles");
  check_tx_figures();
  check_rx_figures(arg_frames * slots_of(arg_prof) / 2);
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
endtask

// Worst time from a position's last LLR at rx_llr to the cycle of the block
// holding its last payload bit, over positions of frames carried whole.
function automatic int latency_worst(int prof);
  int              k;
  int              slots;
  int              worst = -1;
  tag_cycles_t     rx_cycle_of;
  int unsigned     seq = 0;
  int              frames;

  k = NUM_COLS - rows_of(prof);
  slots = slots_of(prof);
  rx_cycle_of = rx_cycles_by_tag();
  frames = int'(tb_synd_count(0));

  for (int frame = 0; frame < frames; frame++) begin
    longint unsigned start;
    int              ready = 0;
    int              blocks;
    start = tx_first_word + longint'(frame) * WORDS_PER_FRAME - TX_MAP_LEAD;
    while (seq + ready < source.take_cycle.size() && source.take_cycle[seq+ready] < start) ready++;
    blocks = ready < slots ? ready : slots;
    for (int pos = 0; pos < POS_PER_FRAME && blocks == slots; pos++) begin
      longint first_bit = longint'(pos) * k * Z;
      longint last_bit = longint'(pos + 1) * k * Z - 1;
      longint payload_end = OH_BITS + longint'(CLIENT_W) * blocks - 1;
      int     block;
      longint word_tag;
      if (last_bit > payload_end) last_bit = payload_end;
      if (last_bit < OH_BITS || last_bit < first_bit) continue;
      block = int'((last_bit - OH_BITS) / CLIENT_W);
      word_tag = longint'(tx_first_word) + longint'(frame) * WORDS_PER_FRAME + 6 * pos + 5;
      if (!rx_cycle_of.exists(word_tag) || !sb.out_cycle.exists(seq + block)) continue;
      if (int'(sb.out_cycle[seq+block] - rx_cycle_of[word_tag]) > worst)
        worst = int'(sb.out_cycle[seq+block] - rx_cycle_of[word_tag]);
    end
    seq += blocks;
  end
  return worst;
endfunction

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_test(string name);
  read_args();
  case (name)
    "regs_basic":        test_regs_basic();
    "tx_single_profile": test_tx_single_profile();
    "e2e_awgn":          test_e2e_awgn();
    "align_offsets":     test_align_offsets();
    "relock":            test_relock();
    "zero_burst":        test_zero_burst();
    "client_rates":      test_client_rates();
    "resets":            test_resets();
    "switch":            test_switch();
    "switch_lost_lock":  test_switch_lost_lock();
    "iter_change":       test_iter_change();
    "perf":              test_perf();
    default:             fail($sformatf("no test named %s", name));
  endcase
endtask
