// ============================================================================
// tb_stop_tests.svh : early stopping and forced clock gates
// ============================================================================

localparam logic [31:0] EARLY_STOP_BIT = 32'(1 << DEC_EARLY_STOP);
localparam logic [31:0] GATE_OPEN_BIT = 32'(1 << CTRL_GATE_OPEN);

function automatic logic [31:0] dec_reset_value();
  return 32'((DEC_OFFSET_RESET << DEC_OFFSET_LSB) | N_PROC);
endfunction

// A STATUS read just before each change lets the cover module see the
// window full, and a change in hunt would test nothing of it.
task automatic expect_window_full(string what);
  apb.read_ok(REG_STATUS, apb.status);
  if (!apb.status[ST_RX_LOCK] || !apb.status[ST_RX_RUN])
    fail($sformatf("%s at cycle %0d with STATUS 0x%08h", what, cycle, apb.status));
endtask

task automatic flip_early_stop();
  bit err;
  expect_window_full("EARLY_STOP change");
  apb.apb_write(REG_DEC, dec_q ^ EARLY_STOP_BIT, err);
  if (err) fail("DEC write changing EARLY_STOP refused");
  $display("stop: cycle %0d EARLY_STOP %0d", cycle, dec_q[DEC_EARLY_STOP]);
endtask

task automatic flip_gate_open();
  expect_window_full("GATE_OPEN change");
  apb.write_ok(REG_CTRL, ctrl_q ^ GATE_OPEN_BIT);
  $display("stop: cycle %0d GATE_OPEN %0d", cycle, ctrl_q[CTRL_GATE_OPEN]);
endtask

// ============================================================================
// stop_toggle
// ============================================================================
// EARLY_STOP is changed +changes times with the window full, each change
// +spacing_min to +spacing_max cycles after the last. With +gates=1 every
// step also flips GATE_OPEN or scan_en, scan_en at any phase of a slot.
task automatic test_stop_toggle();
  int changes = 3;
  int spacing_min = 5 * WORDS_PER_FRAME;
  int spacing_max = 5 * WORDS_PER_FRAME;
  int gates = 0;
  int error_free = 0;
  void'($value$plusargs("changes=%d", changes));
  void'($value$plusargs("spacing_min=%d", spacing_min));
  void'($value$plusargs("spacing_max=%d", spacing_max));
  void'($value$plusargs("gates=%d", gates));
  void'($value$plusargs("error_free=%d", error_free));
  random_state ^= 64'(seed) * 64'h9E37_79B9_7F4A_7C15;
  void'(random_below(1));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  for (int n = 0; n < changes; n++) begin
    flip_early_stop();
    if (gates != 0) begin
      int step = random_range(0, 2);
      if (step == 0) flip_gate_open();
      if (step == 1) begin
        wait_cycles(random_range(0, NUM_PHASES - 1));
        scan_en = !scan_en;
        $display("stop: cycle %0d scan_en %0d", cycle, scan_en);
      end
    end
    wait_cycles(random_range(spacing_min, spacing_max));
  end

  wait_frames(4);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  if (error_free != 0) check_error_free();
endtask

// ============================================================================
// stop_snapshots
// ============================================================================
// Snapshots under traffic at random spacing, half of them clearing, with
// EARLY_STOP and ITERS moved between some of them. Every counter word and
// bin is compared with the model, and UPDATES of each snapshot is held to
// the sum of its bins.
task automatic test_stop_snapshots();
  int snapshots = 12;
  void'($value$plusargs("snapshots=%d", snapshots));
  random_state ^= 64'(seed) * 64'h9E37_79B9_7F4A_7C15;
  void'(random_below(1));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);

  for (int n = 0; n < snapshots; n++) begin
    longint unsigned hist_bins[] = new[N_PROC + 1];
    logic [31:0]     data;
    bit              err;
    wait_cycles(random_range(NUM_PHASES, 3 * WORDS_PER_FRAME));
    if (random_chance(30)) flip_early_stop();
    if (random_chance(20)) begin
      int iters = random_range(2, N_PROC);
      apb.scw_set_iters(iters, err);
      if (err) fail($sformatf("ITERS %0d refused", iters));
    end
    apb.scw_status(random_chance(50));
    if (HISTOGRAM != 0) begin
      for (int bin = 0; bin <= N_PROC; bin++) begin
        apb.read_ok(REG_HIST_BASE + 16'(4 * bin), data);
        hist_bins[bin] = longint'(data);
      end
      check_updates_bound(apb.counters[CNT_UPDATES], hist_bins);
    end
  end

  drain();
  check_tx_figures();
  check_rx_figures(4 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
endtask

// ============================================================================
// regs_stop
// ============================================================================
// Reset values and access of DEC.EARLY_STOP, CTRL.GATE_OPEN and CNT[14],
// with a DEC read in the first cycle after each rst_n
task automatic block_reset_read_dec(string what);
  logic [31:0] data;
  bit          err;
  rst_n <= 1'b0;
  wait_cycles(6);
  rst_n <= 1'b1;
  ctrl_q = '0;
  dec_q  = dec_reset_value();
  apb.apb_read(REG_DEC, data, err);
  if (err || data !== dec_reset_value())
    fail($sformatf("DEC in the first cycle after %s is 0x%08h err %0d", what, data, err));
  tx_model = TX_PATH ? scw_dpi_tx_new(Z) : -1;
  renew_rx_model();
  apb.read_ok(REG_CTRL, data);
  if (data !== 32'h0) fail($sformatf("CTRL after %s is 0x%08h", what, data));
endtask

task automatic expect_dec(logic [31:0] expected, string what);
  logic [31:0] data;
  apb.read_ok(REG_DEC, data);
  if (data !== expected) fail($sformatf("DEC %s reads 0x%08h, expected 0x%08h", what, data, expected));
endtask

task automatic expect_ctrl(logic [31:0] expected, string what);
  logic [31:0] data;
  apb.read_ok(REG_CTRL, data);
  if (data !== expected)
    fail($sformatf("CTRL %s reads 0x%08h, expected 0x%08h", what, data, expected));
endtask

task automatic test_regs_stop();
  localparam logic [15:0] UPDATES_ADDR = REG_CNT_BASE + 16'(4 * CNT_UPDATES);
  logic [31:0] data;
  logic [31:0] value;
  bit          err;

  setup_models(-1.0, PROF_5_6);
  block_reset_read_dec("the first rst_n");

  // UPDATES after reset, and read-only
  apb.scw_status();
  if (apb.counters[CNT_UPDATES] !== 32'h0)
    fail($sformatf("UPDATES after reset is 0x%08h", apb.counters[CNT_UPDATES]));
  apb.apb_read(UPDATES_ADDR, data, err);
  if (err) fail("read of CNT[14] gave pslverr");
  apb.apb_write(UPDATES_ADDR, 32'hFFFF_FFFF, err);
  if (!err) fail("write to CNT[14] gave no pslverr");
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_ADDR]) fail("ERR.ADDR not set by a write to CNT[14]");
  apb.write_ok(REG_ERR, 32'(1 << ERR_ADDR));
  apb.apb_read(UPDATES_ADDR + 16'd4, data, err);
  if (!err) fail("read past CNT[14] gave no pslverr");
  apb.write_ok(REG_ERR, 32'(1 << ERR_ADDR));

  // EARLY_STOP written whole and by byte 1 alone
  value = dec_reset_value() | EARLY_STOP_BIT;
  apb.write_ok(REG_DEC, value);
  expect_dec(value, "with EARLY_STOP written");
  apb.apb_write(REG_DEC, 32'h0, err, 4'b0010);
  if (err) fail("DEC byte 1 write refused");
  value = 32'(N_PROC);
  expect_dec(value, "after a byte 1 write of zero");
  apb.apb_write(REG_DEC, EARLY_STOP_BIT | 32'(3 << DEC_OFFSET_LSB), err, 4'b0010);
  if (err) fail("DEC byte 1 write refused");
  value = 32'(N_PROC) | EARLY_STOP_BIT | 32'(3 << DEC_OFFSET_LSB);
  expect_dec(value, "after a byte 1 write of EARLY_STOP and OFFSET 3");
  apb.apb_write(REG_DEC, 32'h0000_0005 | EARLY_STOP_BIT, err, 4'b0001);
  if (err) fail("DEC byte 0 write refused");
  value = 32'(5) | EARLY_STOP_BIT | 32'(3 << DEC_OFFSET_LSB);
  expect_dec(value, "after a byte 0 write of ITERS 5");

  // Refused writes leave EARLY_STOP alone
  apb.write_ok(REG_ERR, 32'h3FF);
  apb.apb_write(REG_DEC, 32'h0, err);
  if (!err) fail("DEC write of ITERS 0 accepted");
  expect_dec(value, "after a refused write clearing EARLY_STOP");
  if (N_PROC < 15) begin
    apb.apb_write(REG_DEC, 32'(N_PROC + 1) | 32'(1 << DEC_OFFSET_LSB), err);
    if (!err) fail("DEC write of ITERS above N_PROC accepted");
    expect_dec(value, "after a refused write of ITERS above N_PROC");
  end
  apb.read_ok(REG_ERR, data);
  if (!data[ERR_ITER_RANGE]) fail("ERR.ITER_RANGE not set by the refused DEC writes");
  value = 32'(N_PROC) | 32'(1 << DEC_OFFSET_LSB);
  apb.write_ok(REG_DEC, value);
  expect_dec(value, "with EARLY_STOP cleared");
  apb.write_ok(REG_DEC, value | EARLY_STOP_BIT);

  // GATE_OPEN written whole and by byte 1 alone
  apb.write_ok(REG_CTRL, GATE_OPEN_BIT);
  expect_ctrl(GATE_OPEN_BIT, "with GATE_OPEN written");
  apb.apb_write(REG_CTRL, 32'h0, err, 4'b0001);
  if (err) fail("CTRL byte 0 write refused");
  expect_ctrl(GATE_OPEN_BIT, "after a byte 0 write of zero");
  apb.apb_write(REG_CTRL, 32'h0, err, 4'b0010);
  if (err) fail("CTRL byte 1 write refused");
  expect_ctrl(32'h0, "after a byte 1 write of zero");
  apb.write_ok(REG_CTRL, GATE_OPEN_BIT | 32'(1 << CTRL_RX_EN));

  // Path resets keep both fields
  apb.write_ok(REG_CTRL, GATE_OPEN_BIT | 32'((1 << CTRL_RX_EN) | (1 << CTRL_RX_SRST)));
  wait_cycles(20);
  apb.write_ok(REG_CTRL, GATE_OPEN_BIT | 32'(1 << CTRL_RX_EN));
  expect_dec(value | EARLY_STOP_BIT, "after an RX reset");
  if (TX_PATH != 0) begin
    apb.write_ok(REG_CTRL, GATE_OPEN_BIT | 32'((1 << CTRL_RX_EN) | (1 << CTRL_TX_SRST)));
    wait_cycles(20);
    apb.write_ok(REG_CTRL, GATE_OPEN_BIT | 32'(1 << CTRL_RX_EN));
    expect_dec(value | EARLY_STOP_BIT, "after a TX reset");
  end
  expect_ctrl(GATE_OPEN_BIT | 32'(1 << CTRL_RX_EN), "after the path resets");

  // rst_n clears both
  block_reset_read_dec("a second rst_n");
  apb.scw_status();
  if (apb.counters[CNT_UPDATES] !== 32'h0)
    fail($sformatf("UPDATES after the second reset is 0x%08h", apb.counters[CNT_UPDATES]));
  check_scoreboard(arg_prof);
endtask

task automatic run_stop_test(string name, output bit found);
  found = 1;
  case (name)
    "stop_toggle":    test_stop_toggle();
    "stop_snapshots": test_stop_snapshots();
    "regs_stop":      test_regs_stop();
    default:          found = 0;
  endcase
endtask
