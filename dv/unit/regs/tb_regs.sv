// ============================================================================
// tb_regs.sv : register block testbench
// ============================================================================

module tb_regs #(
    parameter bit TX_PATH   = 1,
    parameter bit HISTOGRAM = 1,
    parameter int SEED      = 1
);

  import scw_pkg::*;
  import scw_regmap_pkg::*;

  // ==========================================================================
  // Model glue
  // ==========================================================================
  import "DPI-C" function void tb_prof_clear();
  import "DPI-C" function int tb_prof_reference(
    input int rate,
    input int z
  );
  import "DPI-C" function void tb_prof_set_rows(input int rows);
  import "DPI-C" function void tb_prof_set_memory(input int memory);
  import "DPI-C" function void tb_prof_set(
    input int m,
    input int j,
    input int c,
    input int nz,
    input int shift
  );
  import "DPI-C" function int tb_prof_rows();
  import "DPI-C" function int tb_prof_memory();
  import "DPI-C" function int tb_prof_nz(
    input int m,
    input int j,
    input int c
  );
  import "DPI-C" function int tb_prof_shift(
    input int m,
    input int j,
    input int c
  );
  import "DPI-C" function int tb_prof_load(input int z);
  import "DPI-C" function int tb_prof_model_cause();
  import "DPI-C" function int tb_prof_model_lanes_agree();
  import "DPI-C" function int tb_header_count();
  import "DPI-C" function int tb_header_value(input int index);
  import "DPI-C" function int tb_header_entry(
    input int slot,
    input int m,
    input int j,
    input int c
  );
  import "DPI-C" function int tb_lane(
    input int group,
    input int lane,
    input int field
  );

  localparam int LOAD_CYCLES = 30;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic clk;
  logic rst;
  logic irq;

  scw_apb_if apb ();
  scw_cfg_if cfg ();
  scw_txctl_if txctl ();
  scw_rxctl_if rxctl ();
  scw_statrd_if snap ();

  scw_regs #(
      .TX_PATH  (TX_PATH),
      .HISTOGRAM(HISTOGRAM)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .apb  (apb.completer),
      .cfg  (cfg.regs),
      .txctl(txctl.regs),
      .rxctl(rxctl.regs),
      .snap (snap.regs),
      .irq  (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Statistics stand-in
  // ==========================================================================
  logic [NUM_CNT_WORDS-1:0][DATA_W-1:0] cnt_live;
  logic [NUM_CNT_WORDS-1:0][DATA_W-1:0] cnt_snap;
  logic [    HIST_BINS-1:0][DATA_W-1:0] hist_live;
  logic [    HIST_BINS-1:0][DATA_W-1:0] hist_snap;

  assign snap.cnt  = cnt_snap;
  assign snap.hist = hist_snap;

  always @(posedge clk) begin
    if (snap.take) begin
      cnt_snap  <= cnt_live;
      hist_snap <= hist_live;
      if (snap.clear) begin
        cnt_live  <= '0;
        hist_live <= '0;
      end
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  int unsigned       cycle;
  int                arm_pulses;
  int unsigned       arm_cycle;
  logic              arm_slot_seen;
  logic        [3:0] arm_lead_seen;
  int                take_pulses;
  int                clear_pulses;
  int unsigned       take_cycle;
  int                busy_cycles;
  int unsigned       busy_first;
  logic        [1:0] valid_prev;
  int unsigned       valid_rise_cycle [2];
  logic              err_illegal_prev;
  int unsigned       illegal_cycle;

  // Each sample is taken at a rising edge and sees the cycle that it ends.
  initial begin
    forever begin
      @(posedge clk);
      monitor_sample();
    end
  end

  task automatic monitor_sample();
    if (txctl.arm) begin
      arm_pulses++;
      arm_cycle     = cycle;
      arm_slot_seen = txctl.arm_slot;
      arm_lead_seen = txctl.arm_lead;
    end
    if (snap.take) begin
      take_pulses++;
      take_cycle = cycle;
    end
    if (snap.clear) clear_pulses++;
    if (u_dut.load_busy) begin
      if (busy_cycles == 0) busy_first = cycle;
      busy_cycles++;
    end
    for (int s = 0; s < 2; s++) begin
      if (cfg.slot_valid[s] && !valid_prev[s]) valid_rise_cycle[s] = cycle;
    end
    valid_prev = cfg.slot_valid;
    if (u_dut.err_q[ERR_PROF_ILLEGAL] && !err_illegal_prev) illegal_cycle = cycle;
    err_illegal_prev = u_dut.err_q[ERR_PROF_ILLEGAL];
    cycle++;
  endtask

  // ==========================================================================
  // Checks and test bookkeeping
  // ==========================================================================
  string test_name;
  int    errors;
  int    test_errors;
  int    passed;
  int    failed;

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("FAIL %s: %s", test_name, message);
    end
  endfunction

  function automatic void check_word(input logic [31:0] seen, input logic [31:0] expected,
                                     input string what);
    check(seen === expected, $sformatf("%s read 0x%08h, expected 0x%08h", what, seen, expected));
  endfunction

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = errors;
  endtask

  task automatic end_test();
    if (errors == test_errors) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
    end
  endtask

  // ==========================================================================
  // APB requester
  // ==========================================================================
  int unsigned access_cycle;

  // Inputs change 1 ns after a rising edge and outputs are sampled at the
  // edge. Blocking assignments are used because Verilator was seen to commit
  // nonblocking assignments of one process out of order across loop passes.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // apb_begin returns early in the access cycle, so a caller can change
  // other inputs for that cycle.
  task automatic apb_begin(input logic [15:0] addr, input bit write, input logic [31:0] data,
                           input logic [3:0] strb);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.paddr   = addr;
    apb.pwrite  = write;
    apb.pwdata  = write ? data : 32'h0;
    apb.pstrb   = write ? strb : 4'h0;
    apb.pprot   = 3'b010;
    step();
    apb.penable = 1'b1;
  endtask

  task automatic apb_finish(output logic [31:0] rdata, output bit err);
    int waits;
    waits = 0;
    @(posedge clk);
    while (apb.pready !== 1'b1) begin
      waits++;
      if (waits > 64) $fatal(1, "no pready");
      @(posedge clk);
    end
    rdata = apb.prdata;
    err   = apb.pslverr;
    #1;
    access_cycle = cycle - 1;
    apb.psel     = 1'b0;
    apb.penable  = 1'b0;
  endtask

  // Transfer service. Verilator inlines every task at each call, so the APB
  // sequence runs once in its own process and callers only hand over a request.
  logic [15:0] xfer_addr;
  bit          xfer_write;
  logic [31:0] xfer_data;
  logic [ 3:0] xfer_strb;
  logic [31:0] xfer_rdata;
  bit          xfer_err;
  bit          xfer_request;
  bit          xfer_ack;

  initial begin
    xfer_request = 1'b0;
    xfer_ack     = 1'b0;
    forever begin
      wait (xfer_request);
      apb_begin(xfer_addr, xfer_write, xfer_data, xfer_strb);
      apb_finish(xfer_rdata, xfer_err);
      xfer_ack = 1'b1;
      wait (!xfer_request);
      xfer_ack = 1'b0;
    end
  end

  task automatic apb_xfer(input logic [15:0] addr, input bit write, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    xfer_addr    = addr;
    xfer_write   = write;
    xfer_data    = data;
    xfer_strb    = strb;
    xfer_request = 1'b1;
    wait (xfer_ack);
    rdata        = xfer_rdata;
    err          = xfer_err;
    xfer_request = 1'b0;
    wait (!xfer_ack);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, output bit err,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    apb_xfer(addr, 1'b1, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    apb_xfer(addr, 1'b0, 32'h0, 4'h0, data, err);
  endtask

  // Checked forms
  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0,
                    input logic [3:0] strb = 4'hF);
    bit err;
    apb_write(addr, data, err, strb);
    check(err == expect_err, $sformatf(
          "write 0x%04h data 0x%08h strb %b: pslverr %0d, expected %0d",
          addr,
          data,
          strb,
          err,
          expect_err
          ));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    apb_read(addr, data, err);
    check(err == expect_err, $sformatf(
          "read 0x%04h: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_word(data, expected, what);
  endtask

  task automatic idle(input int cycles);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    repeat (cycles) step();
  endtask

  // ==========================================================================
  // Expected values from the register map
  // ==========================================================================
  function automatic logic [31:0] build_value();
    return {18'd0, HISTOGRAM, TX_PATH, 4'(N_PROC), 8'(Z)};
  endfunction

  function automatic logic [31:0] dec_reset();
    return 32'(N_PROC) | (32'd1 << 8);
  endfunction

  // Writable fields of CTRL and DEC
  localparam logic [31:0] CTRL_FIELDS = 32'h0000_0137;
  localparam logic [31:0] DEC_FIELDS = 32'h0000_130F;
  localparam logic [31:0] GATE_OPEN = 32'h0000_0100;
  localparam logic [31:0] EARLY_STOP = 32'h0000_1000;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strb, input logic [31:0] bits);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return ((old_value & ~mask) | (data & mask)) & bits;
  endfunction

  function automatic logic [15:0] entry_addr(input int slot, input int m, input int j, input int c);
    return 16'(32'h1000 * (slot + 1) + 32'h400 + 4 * ((4 * m + j) * 24 + c));
  endfunction

  function automatic logic [15:0] rows_addr(input int slot);
    return 16'(32'h1000 * (slot + 1));
  endfunction

  function automatic logic [15:0] memory_addr(input int slot);
    return 16'(32'h1000 * (slot + 1) + 32'h4);
  endfunction

  // ==========================================================================
  // Bench-side input defaults
  // ==========================================================================
  task automatic quiet_inputs();
    txctl.running       = 1'b0;
    txctl.active_slot   = 1'b0;
    txctl.pending       = 1'b0;
    txctl.pending_slot  = 1'b0;
    txctl.countdown     = '0;
    txctl.chain_frames  = '0;
    txctl.in_use        = '0;
    txctl.frame_start   = 1'b0;
    txctl.commit        = 1'b0;
    txctl.start_refused = 1'b0;
    rxctl.in_use        = '0;
    rxctl.claim         = '0;
    rxctl.arm_pending   = '0;
    rxctl.lock          = 1'b0;
    rxctl.running       = 1'b0;
    rxctl.rx_slot       = 1'b0;
    rxctl.armed         = 1'b0;
    rxctl.slot_invalid  = 1'b0;
    rxctl.unannounced   = 1'b0;
    rxctl.uncorrectable = 1'b0;
    rxctl.lock_loss     = 1'b0;
  endtask

  // One-cycle receive hold of the slots given: a voted arm or a claim
  function automatic void hold_slots(input bit arm, input logic [1:0] slots);
    rxctl.claim       = arm ? 2'b00 : slots;
    rxctl.arm_pending = arm ? slots : 2'b00;
  endfunction

  task automatic reset_block(input int cycles = 4);
    rst = 1'b1;
    idle(cycles);
    rst = 1'b0;
    step();
  endtask

  task automatic clear_err();
    wr(REG_ERR, 32'h3FF);
  endtask

  task automatic err_expect(input logic [9:0] expected, input string what);
    rd_check(REG_ERR, 32'(expected), what);
  endtask

  // ==========================================================================
  // Profile buffer, bench side
  // ==========================================================================
  int p_rows;
  int p_memory;
  int p_nz   [NUM_MATS][MAX_ROWS][NUM_COLS];
  int p_shift[NUM_MATS][MAX_ROWS][NUM_COLS];

  task automatic prof_from_model();
    p_rows   = tb_prof_rows();
    p_memory = tb_prof_memory();
    for (int m = 0; m < NUM_MATS; m++)
      for (int j = 0; j < MAX_ROWS; j++)
        for (int c = 0; c < NUM_COLS; c++) begin
          p_nz[m][j][c]    = tb_prof_nz(m, j, c);
          p_shift[m][j][c] = tb_prof_shift(m, j, c);
        end
  endtask

  task automatic prof_to_model();
    tb_prof_clear();
    tb_prof_set_rows(p_rows);
    tb_prof_set_memory(p_memory);
    for (int m = 0; m < NUM_MATS; m++)
      for (int j = 0; j < MAX_ROWS; j++)
        for (int c = 0; c < NUM_COLS; c++) tb_prof_set(m, j, c, p_nz[m][j][c], p_shift[m][j][c]);
  endtask

  // Index 0 and 1 are the memory-2 profiles, 2 and 3 the memory-3 ones.
  task automatic prof_reference(input int index);
    int status;
    tb_prof_clear();
    status = tb_prof_reference(index, Z);
    check(status == 0, $sformatf("no reference profile %0d", index));
    prof_from_model();
  endtask

  function automatic int rows_used();
    return (p_rows > MAX_ROWS) ? MAX_ROWS : (p_rows < 0 ? 0 : p_rows);
  endfunction

  // Matrices that a legal profile of the buffer's memory may use
  function automatic int mats_used();
    return (p_memory == MAX_MEMORY) ? NUM_MATS : NUM_MATS - 1;
  endfunction

  function automatic int column_degree(input int c);
    int degree = 0;
    for (int m = 0; m < NUM_MATS; m++)
    for (int j = 0; j < rows_used(); j++) degree += (p_nz[m][j][c] != 0) ? 1 : 0;
    return degree;
  endfunction

  function automatic int edge_count();
    int count = 0;
    for (int c = 0; c < NUM_COLS; c++) count += column_degree(c);
    return count;
  endfunction

  // Writes every word of the slot; the shift field holds 8 bits.
  task automatic prof_write(input int slot);
    wr(rows_addr(slot), 32'(p_rows) & 32'h7);
    wr(memory_addr(slot), 32'(p_memory) & 32'h3);
    for (int m = 0; m < NUM_MATS; m++)
      for (int j = 0; j < MAX_ROWS; j++)
        for (int c = 0; c < NUM_COLS; c++) begin
          wr(entry_addr(slot, m, j, c),
             (32'(p_nz[m][j][c] != 0) << 16) | (32'(p_shift[m][j][c]) & 32'hFF));
        end
  endtask

  // Starts a load and checks its timing, cause, valid bit and lane tables.
  // It runs in a process of its own for the same reason as the transfers.
  int    load_slot;
  int    load_expected;
  string load_what;
  bit    load_request;
  bit    load_ack;

  initial begin
    load_request = 1'b0;
    load_ack     = 1'b0;
    forever begin
      wait (load_request);
      load_service(load_slot, load_expected, load_what);
      load_ack = 1'b1;
      wait (!load_request);
      load_ack = 1'b0;
    end
  end

  task automatic prof_load_check(input int slot, input int expected_cause, input string what);
    load_slot     = slot;
    load_expected = expected_cause;
    load_what     = what;
    load_request  = 1'b1;
    wait (load_ack);
    load_request = 1'b0;
    wait (!load_ack);
  endtask

  task automatic load_service(input int slot, input int expected_cause, input string what);
    int                 model_cause;
    int                 other_cause;
    int unsigned        start;
    logic        [31:0] status;
    bit                 lanes_ok;

    for (int m = 0; m < NUM_MATS; m++)
      for (int j = 0; j < MAX_ROWS; j++) for (int c = 0; c < NUM_COLS; c++) p_shift[m][j][c] &= 255;
    p_rows &= 7;
    p_memory &= 3;
    prof_to_model();
    model_cause = tb_prof_load(Z);
    other_cause = tb_prof_model_cause();
    if (other_cause >= 0) begin
      check(other_cause == model_cause, $sformatf(
            "%s: bench rules give cause %0d but the model gives %0d", what, model_cause, other_cause
            ));
      check(tb_prof_model_lanes_agree() != 0, $sformatf(
            "%s: bench lane table differs from the model's", what));
    end
    if (expected_cause >= 0) begin
      check(model_cause == expected_cause, $sformatf(
            "%s: bench built cause %0d but the model gives %0d", what, expected_cause, model_cause
            ));
    end

    prof_write(slot);
    clear_err();
    busy_cycles = 0;
    wr(REG_PROF_CMD, 32'h100 | 32'(slot));
    // The load starts at the end of the setup cycle
    start = access_cycle - 1;

    rd(REG_PROF_STATUS, status);
    check(status[PST_BUSY] == 1'b1, $sformatf("%s: BUSY not set after the load command", what));
    idle(LOAD_CYCLES + 2);
    check(busy_cycles == LOAD_CYCLES, $sformatf("%s: BUSY high %0d cycles", what, busy_cycles));
    check(busy_first == start + 1, $sformatf(
          "%s: BUSY rose %0d cycles after the command", what, busy_first - start));

    rd(REG_PROF_STATUS, status);
    check(status[PST_BUSY] == 1'b0, $sformatf("%s: BUSY still set", what));
    check(32'(status[PST_CAUSE0+4*slot+:4]) == 32'(model_cause), $sformatf(
          "%s: CAUSE%0d %0d, model %0d", what, slot, status[PST_CAUSE0+4*slot+:4], model_cause));
    check(status[PST_VALID+slot] == (model_cause == 0), $sformatf(
          "%s: VALID%0d %0d with cause %0d", what, slot, status[PST_VALID+slot], model_cause));
    check(cfg.slot_valid[slot] == (model_cause == 0), $sformatf("%s: cfg slot_valid wrong", what));
    if (model_cause == 0) begin
      check(valid_rise_cycle[slot] == start + LOAD_CYCLES + 1, $sformatf(
            "%s: valid rose %0d cycles after the command", what, valid_rise_cycle[slot] - start));
      err_expect(10'h000, {what, ": ERR after a legal load"});
      check(cfg.prof[slot].num_edges == EDGE_W'(edge_count()), $sformatf(
            "%s: num_edges %0d, expected %0d", what, cfg.prof[slot].num_edges, edge_count()));
    end else begin
      check(illegal_cycle == start + LOAD_CYCLES + 1, $sformatf(
            "%s: PROF_ILLEGAL rose %0d cycles after the command", what, illegal_cycle - start));
      err_expect(10'h002, {what, ": ERR after an illegal load"});
    end
    check(cfg.prof[slot].rows == 3'(p_rows), $sformatf("%s: rows %0d", what, cfg.prof[slot].rows));
    check(cfg.prof[slot].memory == MEM_W'(p_memory), $sformatf(
          "%s: memory %0d, expected %0d", what, cfg.prof[slot].memory, p_memory));

    lanes_ok = 1'b1;
    for (int g = 0; g < NUM_PHASES; g++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_t lane;
        lane = cfg.prof[slot].lanes[g][l];
        if (32'(lane.valid) != 32'(tb_lane(g, l, 0))) lanes_ok = 1'b0;
        else if (lane.valid) begin
          if (32'(lane.mat) != 32'(tb_lane(g, l, 1))) lanes_ok = 1'b0;
          if (32'(lane.row) != 32'(tb_lane(g, l, 2))) lanes_ok = 1'b0;
          if (32'(lane.shift) != 32'(tb_lane(g, l, 3))) lanes_ok = 1'b0;
        end
        if (!lanes_ok) begin
          check(0, $sformatf(
                "%s: lane %0d of group %0d is %0d %0d %0d %0d, model %0d %0d %0d %0d",
                what,
                l,
                g,
                lane.valid,
                lane.mat,
                lane.row,
                lane.shift,
                tb_lane(
                    g, l, 0
                ),
                tb_lane(
                    g, l, 1
                ),
                tb_lane(
                    g, l, 2
                ),
                tb_lane(
                    g, l, 3
                )
                ));
          return;
        end
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    logic [31:0] data;
    begin_test("reset_values");
    rd_check(REG_ID, ID_VALUE, "ID");
    rd_check(REG_BUILD, build_value(), "BUILD");
    rd_check(REG_CTRL, 32'h0, "CTRL");
    rd_check(REG_DEC, dec_reset(), "DEC");
    rd_check(REG_STATUS, 32'h0, "STATUS");
    rd_check(REG_ERR, 32'h0, "ERR");
    rd_check(REG_IRQ_EN, 32'h0, "IRQ_EN");
    rd_check(REG_PROF_CMD, 32'h0, "PROF_CMD");
    rd_check(REG_PROF_STATUS, 32'h0, "PROF_STATUS");
    rd_check(REG_ARM, 32'h0, "ARM");
    rd_check(REG_SNAP, 32'h0, "SNAP");
    for (int s = 0; s < 2; s++) begin
      rd_check(rows_addr(s), 32'h0, $sformatf("SLOT%0d ROWS", s));
      rd_check(memory_addr(s), 32'(MIN_MEMORY), $sformatf("SLOT%0d MEMORY", s));
      rd_check(entry_addr(s, 0, 0, 0), 32'h0, "first entry");
      rd_check(entry_addr(s, 2, 3, 23), 32'h0, "last B2 entry");
      rd_check(entry_addr(s, 3, 0, 0), 32'h0, "first B3 entry");
      rd_check(entry_addr(s, 3, 3, 23), 32'h0, "last entry");
    end
    check(cfg.iters == ITER_W'(N_PROC) && cfg.offset == 2'd1 && !cfg.early_stop,
          "cfg decoder settings after reset");
    check(cfg.slot_valid == 2'b00 && !cfg.tx_en && !cfg.rx_en && !cfg.tx_rst && !cfg.rx_rst,
          "cfg control after reset");
    check(!irq, "irq after reset");
    rd(REG_ERR, data);
    check(data == 0, "a read of a command register sets no error");
    end_test();
  endtask

  task automatic test_first_cycle_after_reset();
    logic [31:0] data;
    bit          err;
    begin_test("first_cycle_after_reset");
    wr(REG_CTRL, 32'h37);
    wr(REG_IRQ_EN, 32'h3FF);

    // Setup phase in the last reset cycle: no effect, zero data, no error
    rst = 1'b1;
    idle(3);
    check(apb.pready == 1'b0, "pready high during reset");
    apb_begin(REG_ID, 1'b0, 32'h0, 4'h0);
    rst = 1'b0;
    apb_finish(data, err);
    check(!err && data == 32'h0, $sformatf("read set up in reset gave 0x%08h err %0d", data, err));

    // A transfer set up in reset and held by pready low has no effect
    rst = 1'b1;
    step();
    apb_begin(REG_DEC, 1'b1, 32'h0000_0203, 4'hF);
    repeat (2) step();
    rst = 1'b0;
    apb_finish(data, err);
    check(!err, "write set up in reset reported an error");
    rd_check(REG_DEC, dec_reset(), "DEC after a write set up in reset");
    rd_check(REG_IRQ_EN, 32'h0, "IRQ_EN reset");

    // An unlisted address set up in reset ends without an error
    rst = 1'b1;
    step();
    apb_begin(16'h0FF0, 1'b0, 32'h0, 4'h0);
    rst = 1'b0;
    apb_finish(data, err);
    check(!err && data == 32'h0, "unlisted read set up in reset");

    // Read and write set up in the first cycle after reset
    rst = 1'b1;
    idle(2);
    rst = 1'b0;
    apb_begin(REG_ID, 1'b0, 32'h0, 4'h0);
    apb_finish(data, err);
    check(!err && data == ID_VALUE, $sformatf(
          "ID read in the first cycle after reset gave 0x%08h err %0d", data, err));
    rst = 1'b1;
    idle(2);
    rst = 1'b0;
    apb_begin(REG_CTRL, 1'b1, 32'h0000_0003, 4'hF);
    apb_finish(data, err);
    check(!err, "write in the first cycle after reset reported an error");
    rd_check(REG_CTRL, 32'h3, "CTRL written in the first cycle after reset");
    wr(REG_CTRL, 32'h0);
    wr(REG_DEC, dec_reset());
    end_test();
  endtask

  task automatic test_read_write_strobes();
    logic [31:0] model_ctrl;
    logic [31:0] model_dec;
    logic [31:0] model_irq;
    logic [31:0] data;
    logic [ 3:0] strb;
    begin_test("read_write_strobes");
    model_ctrl = 0;
    model_dec  = dec_reset();
    model_irq  = 0;
    for (int i = 0; i < 60; i++) begin
      data = $urandom();
      strb = 4'($urandom());
      wr(REG_CTRL, data, 0, strb);
      model_ctrl = merge(model_ctrl, data, strb, CTRL_FIELDS);
      rd_check(REG_CTRL, model_ctrl, "CTRL");
      check(
          cfg.tx_en == model_ctrl[0] && cfg.rx_en == model_ctrl[1]
            && cfg.tx_start_slot == model_ctrl[2] && cfg.tx_rst == model_ctrl[4]
            && cfg.rx_rst == model_ctrl[5] && cfg.gate_open == model_ctrl[8],
          "cfg control fields");

      data = $urandom();
      strb = 4'($urandom());
      data[3:0] = 4'(1 + ($urandom() % N_PROC));
      wr(REG_DEC, data, 0, strb);
      model_dec = merge(model_dec, data, strb, DEC_FIELDS);
      rd_check(REG_DEC, model_dec, "DEC");
      check(cfg.iters == model_dec[3:0] && cfg.offset == model_dec[9:8]
              && cfg.early_stop == model_dec[12], "cfg decoder fields");

      data = $urandom();
      strb = 4'($urandom());
      wr(REG_IRQ_EN, data, 0, strb);
      model_irq = merge(model_irq, data, strb, 32'h3FF);
      rd_check(REG_IRQ_EN, model_irq, "IRQ_EN");
    end

    // Slot words, byte by byte
    wr(rows_addr(0), 32'hFFFF_FFFC, 0, 4'b1110);
    rd_check(rows_addr(0), 32'h0, "ROWS after a write without byte 0");
    wr(rows_addr(0), 32'hFFFF_FFFC, 0, 4'b0001);
    rd_check(rows_addr(0), 32'h4, "ROWS");
    wr(memory_addr(1), 32'hFFFF_FFFF, 0, 4'b1110);
    rd_check(memory_addr(1), 32'(MIN_MEMORY), "MEMORY after a write without byte 0");
    for (int v = 0; v < 4; v++) begin
      wr(memory_addr(1), 32'hFFFF_FFFC | 32'(v), 0, 4'b0001);
      rd_check(memory_addr(1), 32'(v), $sformatf("MEMORY written with %0d", v));
    end
    rd_check(memory_addr(0), 32'(MIN_MEMORY), "MEMORY of the other slot");
    wr(memory_addr(1), 32'(MIN_MEMORY));
    wr(entry_addr(1, 1, 2, 7), 32'hFFFF_FFA5, 0, 4'b0001);
    rd_check(entry_addr(1, 1, 2, 7), 32'h0000_00A5, "entry shift only");
    wr(entry_addr(1, 1, 2, 7), 32'hFFFF_FF00, 0, 4'b0100);
    rd_check(entry_addr(1, 1, 2, 7), 32'h0001_00A5, "entry nonzero only");
    wr(entry_addr(1, 1, 2, 7), 32'h0000_0033, 0, 4'b1010);
    rd_check(entry_addr(1, 1, 2, 7), 32'h0001_00A5, "entry without its bytes");
    wr(entry_addr(1, 1, 2, 7), 32'h0000_0033, 0, 4'b1111);
    rd_check(entry_addr(1, 1, 2, 7), 32'h0000_0033, "entry full word");
    for (int i = 0; i < 40; i++) begin
      int s = $urandom() % 2;
      int m = $urandom() % NUM_MATS;
      int j = $urandom() % 4;
      int c = $urandom() % 24;
      data = $urandom();
      wr(entry_addr(s, m, j, c), data);
      rd_check(entry_addr(s, m, j, c), data & 32'h0001_00FF, $sformatf(
               "entry %0d %0d %0d %0d", s, m, j, c));
    end
    wr(REG_CTRL, 32'h0);
    wr(REG_DEC, dec_reset());
    wr(REG_IRQ_EN, 32'h0);
    end_test();
  endtask

  task automatic test_read_only_and_unlisted();
    logic [15:0] read_only[$];
    logic [15:0] unlisted [$];
    logic [31:0] data;
    begin_test("read_only_and_unlisted");
    read_only = '{REG_ID, REG_BUILD, REG_STATUS, REG_PROF_STATUS, 16'h0044, 16'h0078, 16'h007C};
    if (HISTOGRAM) begin
      read_only.push_back(16'h0100);
      read_only.push_back(16'(32'h100 + 4 * N_PROC));
    end
    unlisted = '{
        16'h001C,
        16'h0028,
        16'h002C,
        16'h0034,
        16'h003C,
        16'h0080,
        16'h00FC,
        16'(32'h100 + 4 * (N_PROC + 1)),
        16'h0200,
        16'h0FFC,
        16'h1008,
        16'h13FC,
        16'h1A00,
        16'h1FFC,
        16'h2008,
        16'h2A00,
        16'h3000,
        16'h8000,
        16'hFFFC,
        16'h0002,
        16'h0009,
        16'h1401,
        16'h4000
    };
    if (!HISTOGRAM) begin
      unlisted.push_back(16'h0100);
      unlisted.push_back(16'(32'h100 + 4 * N_PROC));
    end
    foreach (read_only[i]) begin
      clear_err();
      rd(read_only[i], data);
      wr(read_only[i], 32'hFFFF_FFFF, 1);
      err_expect(10'h080, $sformatf("ERR after a write to read-only 0x%04h", read_only[i]));
    end
    rd_check(REG_ID, ID_VALUE, "ID after writes");
    rd_check(REG_BUILD, build_value(), "BUILD after writes");
    foreach (unlisted[i]) begin
      clear_err();
      rd(unlisted[i], data, 1);
      err_expect(10'h080, $sformatf("ERR after a read of 0x%04h", unlisted[i]));
      clear_err();
      wr(unlisted[i], 32'hFFFF_FFFF, 1);
      err_expect(10'h080, $sformatf("ERR after a write of 0x%04h", unlisted[i]));
    end
    rd_check(REG_CTRL, 32'h0, "CTRL after unlisted writes");
    rd_check(REG_DEC, dec_reset(), "DEC after unlisted writes");
    end_test();
  endtask

  task automatic test_command_strobes();
    begin_test("command_strobes");
    prof_reference(0);
    prof_write(1);
    clear_err();
    busy_cycles = 0;
    take_pulses = 0;
    arm_pulses  = 0;
    wr(REG_PROF_CMD, 32'h101, 0, 4'b0001);
    wr(REG_PROF_CMD, 32'h101, 0, 4'b1110);
    wr(REG_SNAP, 32'h3, 0, 4'b0001);
    wr(REG_SNAP, 32'h3, 0, 4'b1101);
    wr(REG_ARM, 32'h0000_0F01, 0, 4'b1101);
    wr(REG_PROF_CMD, 32'h001, 0, 4'hF);
    wr(REG_SNAP, 32'h2, 0, 4'hF);
    idle(4);
    check(busy_cycles == 0, "a command without both low strobes started a load");
    check(take_pulses == 0, "a command without both low strobes took a snapshot");
    check(arm_pulses == 0, "an arm without both low strobes reached the TX path");
    err_expect(10'h000, "ERR after ignored commands");
    end_test();
  endtask

  task automatic test_err_irq();
    logic [31:0] data;
    begin_test("err_and_irq");
    clear_err();

    // Events from the units
    rxctl.slot_invalid = 1'b1;
    step();
    rxctl.slot_invalid = 1'b0;
    rxctl.unannounced  = 1'b1;
    step();
    rxctl.unannounced   = 1'b0;
    rxctl.uncorrectable = 1'b1;
    step();
    rxctl.uncorrectable = 1'b0;
    txctl.start_refused = 1'b1;
    step();
    txctl.start_refused = 1'b0;
    rxctl.lock          = 1'b1;
    idle(3);
    err_expect(TX_PATH ? 10'h170 : 10'h130, "ERR after unit events and a rising lock");
    rxctl.lock = 1'b0;
    idle(2);
    err_expect(TX_PATH ? 10'h170 : 10'h130, "ERR after a lock dropped without a loss event");
    rxctl.lock_loss = 1'b1;
    step();
    rxctl.lock_loss = 1'b0;
    idle(2);
    err_expect(TX_PATH ? 10'h370 : 10'h330, "ERR after a loss event");

    // Clear per byte
    wr(REG_ERR, 32'hFFFF_FF00, 0, 4'b0010);
    err_expect(10'h070 & (TX_PATH ? 10'h070 : 10'h030), "ERR after clearing byte 1");
    wr(REG_ERR, 32'h0000_0010, 0, 4'b0001);
    err_expect(TX_PATH ? 10'h060 : 10'h020, "ERR after clearing bit 4");

    // Events in the access cycle of a clear win, one in its setup cycle is
    // cleared
    clear_err();
    rxctl.unannounced = 1'b1;
    apb_begin(REG_ERR, 1'b1, 32'h3FF, 4'hF);
    rxctl.unannounced   = 1'b0;
    rxctl.uncorrectable = 1'b1;
    rxctl.lock_loss     = 1'b1;
    apb_finish(data, data[0]);
    rxctl.uncorrectable = 1'b0;
    rxctl.lock_loss     = 1'b0;
    step();
    err_expect(10'h300, "ERR after a clear that met two events in its access cycle");
    clear_err();
    err_expect(10'h000, "ERR after a second clear");

    // Interrupt per enable bit
    for (int b = 0; b < NUM_ERR; b++) begin
      wr(REG_IRQ_EN, 32'(1) << b);
      check(!irq, $sformatf("irq with only enable %0d and no error", b));
    end
    wr(REG_IRQ_EN, 32'h100);
    rxctl.uncorrectable = 1'b1;
    step();
    rxctl.uncorrectable = 1'b0;
    step();
    step();
    check(irq, "irq with UNCORR enabled and set");
    wr(REG_IRQ_EN, 32'h2FF);
    check(!irq, "irq with UNCORR masked");
    wr(REG_IRQ_EN, 32'h100);
    check(irq, "irq with UNCORR unmasked");
    clear_err();
    check(!irq, "irq after the clear");
    wr(REG_IRQ_EN, 32'h0);
    end_test();
  endtask

  task automatic test_status();
    logic [31:0] expected;
    begin_test("status");
    for (int i = 0; i < 40; i++) begin
      logic [31:0] r;
      r                  = $urandom();
      txctl.running      = r[0];
      txctl.active_slot  = r[1];
      txctl.pending      = r[2];
      rxctl.lock         = r[3];
      rxctl.rx_slot      = r[4];
      rxctl.running      = r[5];
      rxctl.armed        = r[6];
      txctl.in_use       = r[11:10];
      rxctl.in_use       = r[13:12];
      txctl.countdown    = r[19:16];
      txctl.chain_frames = r[31:24];
      // A voted arm on its way to window entry shows in RX_ARMED and RX_IN_USE
      rxctl.arm_pending  = (i % 4 == 0) ? 2'(1 << r[8]) : 2'b00;
      step();
      expected = r & 32'hFF0F_3C7F;
      if (!TX_PATH) expected &= 32'h0000_3078;
      expected[9:8] = cfg.slot_valid;
      if (rxctl.arm_pending != '0) begin
        expected[ST_RX_ARMED] = 1'b1;
        expected[ST_RX_IN_USE+:2] |= rxctl.arm_pending;
      end
      rd_check(REG_STATUS, expected, "STATUS");
    end
    quiet_inputs();
    idle(2);
    clear_err();
    end_test();
  endtask

  task automatic test_dec_range();
    logic [3:0] values[$];
    begin_test("dec_iterations_range");
    clear_err();
    values = '{4'd0, 4'(N_PROC + 1), 4'd15};
    foreach (values[i]) begin
      wr(REG_DEC, 32'h0000_0200 | 32'(values[i]), 1);
      rd_check(REG_DEC, dec_reset(), $sformatf("DEC after ITERS %0d", values[i]));
      err_expect(10'h008, $sformatf("ERR after ITERS %0d", values[i]));
      clear_err();
    end
    wr(REG_DEC, 32'h0000_0301);
    rd_check(REG_DEC, 32'h0000_0301, "DEC with ITERS 1");
    wr(REG_DEC, 32'h0000_0000 | 32'(N_PROC));
    rd_check(REG_DEC, 32'(N_PROC), "DEC with ITERS N_PROC");
    wr(REG_DEC, 32'h0000_0200, 0, 4'b0010);
    rd_check(REG_DEC, 32'h200 | 32'(N_PROC), "DEC written without byte 0");
    err_expect(10'h000, "ERR after legal DEC writes");

    // A refused write leaves EARLY_STOP as it was, set or clear
    wr(REG_DEC, EARLY_STOP | 32'h0000_0102);
    rd_check(REG_DEC, EARLY_STOP | 32'h0000_0102, "DEC with EARLY_STOP");
    check(cfg.early_stop, "cfg early stop after a DEC write");
    wr(REG_DEC, 32'h0000_0300, 1);
    rd_check(REG_DEC, EARLY_STOP | 32'h0000_0102, "DEC after a refused write clearing EARLY_STOP");
    check(cfg.early_stop && cfg.iters == 4'd2, "cfg early stop after a refused write");
    err_expect(10'h008, "ERR after a refused write clearing EARLY_STOP");
    clear_err();
    wr(REG_DEC, dec_reset());
    check(!cfg.early_stop, "cfg early stop cleared");
    wr(REG_DEC, EARLY_STOP | 32'(N_PROC + 1), 1);
    rd_check(REG_DEC, dec_reset(), "DEC after a refused write setting EARLY_STOP");
    check(!cfg.early_stop, "cfg early stop after a refused write setting it");
    err_expect(10'h008, "ERR after a refused write setting EARLY_STOP");
    clear_err();

    // Byte 1 alone sets EARLY_STOP and keeps ITERS
    wr(REG_DEC, EARLY_STOP, 0, 4'b0010);
    rd_check(REG_DEC, EARLY_STOP | 32'(N_PROC), "DEC with EARLY_STOP from byte 1");
    wr(REG_DEC, EARLY_STOP | 32'(N_PROC), 0, 4'b0001);
    rd_check(REG_DEC, EARLY_STOP | 32'(N_PROC), "EARLY_STOP kept by a byte-0 write");
    err_expect(10'h000, "ERR after legal EARLY_STOP writes");
    wr(REG_DEC, dec_reset());
    end_test();
  endtask

  task automatic test_reference_profiles();
    begin_test("reference_profiles");
    for (int index = 0; index < 4; index++) begin
      for (int s = 0; s < 2; s++) begin
        prof_reference(index);
        check(p_memory == (index < 2 ? MIN_MEMORY : MAX_MEMORY), $sformatf(
              "reference profile %0d has memory %0d", index, p_memory));
        prof_load_check(s, 0, $sformatf("reference profile %0d slot %0d", index, s));
      end
    end
    end_test();
  endtask

  // The slot is not valid while its lane tables are being rewritten.
  task automatic test_reload();
    begin_test("reload_of_a_valid_slot");
    prof_reference(1);
    prof_load_check(0, 0, "slot 0 before the reload");
    check(cfg.slot_valid[0], "slot 0 not valid before the reload");
    busy_cycles = 0;
    wr(REG_PROF_CMD, 32'h100);
    check(!cfg.slot_valid[0], "slot 0 still valid during its reload");
    idle(LOAD_CYCLES + 1);
    check(cfg.slot_valid[0], "slot 0 not valid after its reload");
    check(busy_cycles == LOAD_CYCLES, $sformatf("reload BUSY high %0d cycles", busy_cycles));
    err_expect(10'h000, "ERR after a reload");
    end_test();
  endtask

  task automatic test_illegal_profiles();
    int k;
    int total;
    begin_test("illegal_profiles");

    // Column 0 of degree 2
    prof_reference(0);
    for (int m = 0; m < NUM_MATS && column_degree(0) > 2; m++)
      for (int j = 0; j < MAX_ROWS && column_degree(0) > 2; j++) p_nz[m][j][0] = 0;
    prof_load_check(0, 2, "degree 2");

    // Column 5 of degree 5
    prof_reference(0);
    for (int m = 1; m < mats_used() && column_degree(5) < 5; m++)
      for (int j = 0; j < 4 && column_degree(5) < 5; j++) p_nz[m][j][5] = 1;
    prof_load_check(1, 2, "degree 5");

    // 81 edges with every column of degree 3 or 4
    for (int rate = 0; rate < 2; rate++) begin
      prof_reference(rate);
      for (int c = 0; c < NUM_COLS && edge_count() < MAX_EDGES + 1; c++) begin
        if (column_degree(c) == 3) begin
          for (int m = 1; m < mats_used() && column_degree(c) == 3; m++)
          for (int j = 0; j < rows_used() && column_degree(c) == 3; j++) begin
            p_nz[m][j][c]    = 1;
            p_shift[m][j][c] = 1;
          end
        end
      end
      total = edge_count();
      check(total == MAX_EDGES + 1, $sformatf("rate %0d: bench reached only %0d edges", rate, total
            ));
      prof_load_check(rate, 3, $sformatf("81 edges at rate %0d", rate));
    end

    // B0 parity part not bidiagonal, same degrees
    for (int rate = 0; rate < 2; rate++) begin
      prof_reference(rate);
      k = NUM_COLS - p_rows;
      p_nz[0][0][k] = 0;
      p_nz[0][2][k] = 1;
      prof_load_check(0, 4, $sformatf("B0 parity at rate %0d", rate));
    end

    // Shifts of Z or more
    prof_reference(0);
    for (int c = 0; c < NUM_COLS; c++) begin
      if (p_nz[2][1][c] != 0) begin
        p_shift[2][1][c] = Z;
        break;
      end
    end
    prof_load_check(1, 5, "shift of Z");
    prof_reference(1);
    p_nz[1][2][3]    = 1;
    p_nz[0][0][3]    = 0;
    p_nz[0][1][3]    = 0;
    p_nz[0][2][3]    = 0;
    p_nz[1][0][3]    = 1;
    p_nz[1][1][3]    = 1;
    p_shift[1][2][3] = 255;
    prof_load_check(0, -1, "shift of 255");

    // Row counts
    for (int r = 0; r < 8; r++) begin
      if (r == 3 || r == 4) continue;
      prof_reference(r % 2);
      p_rows = r;
      prof_load_check(r % 2, 1, $sformatf("rows %0d", r));
    end

    // Entries of an unused row are ignored
    prof_reference(1);
    for (int c = 0; c < NUM_COLS; c++) begin
      p_nz[1][3][c]    = 1;
      p_shift[1][3][c] = 255;
    end
    prof_load_check(1, 0, "rate 7/8 with row 3 filled");
    end_test();
  endtask

  task automatic test_memory_profiles();
    int k;
    int c3;
    begin_test("memory_profiles");

    // Memory field outside 2 and 3, and its place after ROWS
    for (int v = 0; v < 2; v++) begin
      prof_reference(v);
      p_memory = v;
      prof_load_check(v, 6, $sformatf("memory field %0d", v));
    end
    prof_reference(0);
    p_memory = 0;
    p_rows   = 5;
    prof_load_check(1, 1, "memory field 0 and rows 5");

    // A B3 entry under memory 2, alone and ahead of a degree fault
    prof_reference(0);
    c3 = -1;
    for (int c = 0; c < NUM_COLS && c3 < 0; c++) if (column_degree(c) == 3) c3 = c;
    p_nz[3][1][c3]    = 1;
    p_shift[3][1][c3] = 5;
    prof_load_check(0, 6, "one B3 entry under memory 2");
    prof_reference(1);
    k = -1;
    for (int c = 0; c < NUM_COLS && k < 0; c++) if (column_degree(c) == 4) k = c;
    p_nz[3][0][k] = 1;
    check(column_degree(k) == 5, "bench did not reach degree 5");
    prof_load_check(1, 6, "B3 entry in a degree 5 column under memory 2");

    // B3 entries of an unused row are ignored
    prof_reference(1);
    for (int c = 0; c < NUM_COLS; c++) begin
      p_nz[3][3][c]    = 1;
      p_shift[3][3][c] = 255;
    end
    prof_load_check(0, 0, "memory 2 at R = 3 with B3 row 3 filled");

    // Memory field changed on the reference profiles
    for (int index = 2; index < 4; index++) begin
      prof_reference(index);
      p_memory = MIN_MEMORY;
      prof_load_check(index % 2, 6, $sformatf("profile %0d loaded as memory 2", index));
    end
    prof_reference(0);
    p_memory = MAX_MEMORY;
    prof_load_check(1, 0, "memory-2 profile loaded as memory 3");

    // Later causes under memory 3, each with B3 in use
    for (int index = 2; index < 4; index++) begin
      prof_reference(index);
      for (int m = 0; m < NUM_MATS && column_degree(0) > 2; m++)
      for (int j = 0; j < MAX_ROWS && column_degree(0) > 2; j++) p_nz[m][j][0] = 0;
      prof_load_check(0, 2, $sformatf("profile %0d with a degree 2 column", index));

      prof_reference(index);
      for (int c = 0; c < NUM_COLS && edge_count() < MAX_EDGES + 1; c++) begin
        if (column_degree(c) == 3) begin
          for (int m = 1; m < NUM_MATS && column_degree(c) == 3; m++)
          for (int j = 0; j < rows_used() && column_degree(c) == 3; j++) begin
            if (p_nz[m][j][c] == 0) begin
              p_nz[m][j][c]    = 1;
              p_shift[m][j][c] = 1;
            end
          end
        end
      end
      check(edge_count() == MAX_EDGES + 1, $sformatf(
            "profile %0d: bench reached %0d edges", index, edge_count()));
      prof_load_check(1, 3, $sformatf("profile %0d with 81 edges", index));

      prof_reference(index);
      k = NUM_COLS - p_rows;
      p_nz[0][0][k] = 0;
      p_nz[0][2][k] = 1;
      prof_load_check(0, 4, $sformatf("profile %0d with B0 parity broken", index));

      prof_reference(index);
      for (int c = 0; c < NUM_COLS; c++) begin
        if (p_nz[3][p_rows-1][c] != 0) begin
          p_shift[3][p_rows-1][c] = Z;
          break;
        end
      end
      prof_load_check(1, 5, $sformatf("profile %0d with a B3 shift of Z", index));
    end
    end_test();
  endtask

  task automatic test_random_profiles();
    begin_test("random_profiles");
    for (int n = 0; n < 36; n++) begin
      int kind = n % 3;
      prof_reference(n % 4);
      if ($urandom() % 8 == 0) p_memory = $urandom() % 4;
      if (kind == 0) begin
        // Mutate a few entries of a reference profile
        for (int i = 0; i < 1 + $urandom() % 3; i++) begin
          int m = $urandom() % NUM_MATS;
          int j = $urandom() % 4;
          int c = $urandom() % 24;
          p_nz[m][j][c]    = $urandom() % 2;
          p_shift[m][j][c] = ($urandom() % 4 == 0) ? $urandom() % 256 : $urandom() % Z;
        end
      end else if (kind == 1) begin
        // New shifts only
        for (int m = 0; m < NUM_MATS; m++)
        for (int j = 0; j < 4; j++) for (int c = 0; c < 24; c++) p_shift[m][j][c] = $urandom() % Z;
      end else begin
        // Random masks
        p_rows = ($urandom() % 8 == 0) ? $urandom() % 8 : 3 + $urandom() % 2;
        for (int m = 0; m < NUM_MATS; m++)
        for (int j = 0; j < 4; j++)
        for (int c = 0; c < 24; c++) begin
          p_nz[m][j][c]    = (m < mats_used() && ($urandom() % 100) < 24) ? 1 : 0;
          p_shift[m][j][c] = $urandom() % 256;
        end
      end
      prof_load_check(n % 2, -1, $sformatf("random profile %0d", n));
    end
    end_test();
  endtask

  task automatic test_slot_protection();
    logic [31:0] data;
    bit          err;
    begin_test("slot_write_protection");
    prof_reference(0);
    prof_load_check(0, 0, "slot 0 for protection");
    prof_reference(1);
    prof_load_check(1, 0, "slot 1 for protection");

    for (int s = 0; s < 2; s++) begin
      for (int source = 0; source < 5; source++) begin
        clear_err();
        if (source == 0) txctl.in_use[s] = 1'b1;
        if (source == 1) rxctl.in_use[s] = 1'b1;
        if (source == 3) rxctl.arm_pending[s] = 1'b1;
        step();
        if (source == 2 || source == 4) begin
          // A claim or a voted arm holds its slot from its own cycle, so it
          // shows in STATUS and refuses a write or load whose setup cycle it
          // meets. A voted arm also shows in RX_ARMED.
          bit    arm;
          string what;
          arm  = source == 4;
          what = arm ? "an arm" : "a claim";
          busy_cycles = 0;
          hold_slots(arm, 2'(1 << s));
          apb_begin(REG_STATUS, 1'b0, 32'h0, 4'h0);
          hold_slots(arm, 2'b00);
          apb_finish(data, err);
          check(!err && data[ST_RX_IN_USE+s] && !data[ST_RX_IN_USE+1-s] && data[ST_RX_ARMED] == arm,
                $sformatf("STATUS 0x%08h read in the first cycle of %0s of slot %0d", data, what, s));

          // In the setup cycle of the write, and of the load command
          hold_slots(arm, 2'(1 << s));
          apb_begin(entry_addr(s, 0, 0, 0), 1'b1, 32'h0000_0077, 4'hF);
          hold_slots(arm, 2'b00);
          apb_finish(data, err);
          check(err, $sformatf("slot %0d write met %0s and was accepted", s, what));
          check(cfg.slot_valid[s], $sformatf("slot %0d lost valid to a write refused by %0s", s, what));
          hold_slots(arm, 2'(1 << s));
          apb_begin(REG_PROF_CMD, 1'b1, 32'h100 | 32'(s), 4'hF);
          hold_slots(arm, 2'b00);
          apb_finish(data, err);
          check(err, $sformatf("slot %0d load met %0s and was accepted", s, what));
          idle(2);
          err_expect(10'h001, $sformatf("ERR after refusals by %0s of slot %0d", what, s));
          check(busy_cycles == 0, $sformatf("load refused by %0s ran", what));

          // The other slot does not refuse the write, which has cleared the
          // valid bit by its access cycle
          clear_err();
          hold_slots(arm, 2'(1 << (1 - s)));
          apb_begin(entry_addr(s, 2, 3, 23), 1'b1, 32'h0000_0005, 4'hF);
          hold_slots(arm, 2'b00);
          check(cfg.slot_valid[s] == 1'b0, $sformatf(
                "slot %0d still valid in the access cycle of an accepted write", s));
          apb_finish(data, err);
          check(!err, $sformatf("slot %0d write refused by %0s of the other slot", s, what));
          check(cfg.slot_valid[s] == 1'b0, "accepted write left the slot valid");
          prof_reference(s);
          prof_load_check(s, 0, "reload");
          clear_err();
          continue;
        end
        wr(entry_addr(s, 0, 0, 0), 32'h0000_0077, !(source == 0 && !TX_PATH));
        wr(rows_addr(s), 32'h3, !(source == 0 && !TX_PATH));
        wr(REG_PROF_CMD, 32'h100 | 32'(s), !(source == 0 && !TX_PATH));
        txctl.in_use = '0;
        rxctl.in_use = '0;
        rxctl.arm_pending = '0;
        idle(LOAD_CYCLES + 2);
        if (source == 0 && !TX_PATH) begin
          prof_reference(s);
          prof_load_check(s, 0, "reload without a TX path");
          continue;
        end
        err_expect(10'h001, $sformatf("ERR after refusals of slot %0d from source %0d", s, source));
        check(cfg.slot_valid[s], $sformatf("slot %0d lost valid after refused writes", s));
        rd(entry_addr(s, 0, 0, 0), data);
        check(data != 32'h77, "refused write changed the entry");
        check(busy_cycles == LOAD_CYCLES, "refused load ran");
      end
    end

    // Writes to either slot during a load
    clear_err();
    prof_reference(0);
    wr(REG_PROF_CMD, 32'h100);
    wr(entry_addr(1, 0, 0, 0), 32'h0000_0011, 1);
    wr(rows_addr(0), 32'h0000_0004, 1);
    wr(REG_PROF_CMD, 32'h101, 1);
    wr(REG_PROF_CMD, 32'h100, 1);
    idle(LOAD_CYCLES);
    err_expect(10'h001, "ERR after writes during a load");
    check(cfg.slot_valid == 2'b11, "a load after refusals did not end valid");

    // An accepted write clears the valid bit
    wr(entry_addr(1, 1, 1, 1), 32'h0);
    check(cfg.slot_valid == 2'b01, "write to slot 1 left it valid");
    wr(rows_addr(0), 32'h4);
    check(cfg.slot_valid == 2'b00, "write to slot 0 ROWS left it valid");
    end_test();
  endtask

  task automatic arm_try(input bit slot, input int lead, input bit expect_ok, input string what);
    int pulses_before;
    pulses_before = arm_pulses;
    clear_err();
    wr(REG_ARM, (32'(lead) << 8) | 32'(slot), !expect_ok);
    check((arm_pulses - pulses_before) == (expect_ok ? 1 : 0), $sformatf(
          "%s: %0d arm pulses", what, arm_pulses - pulses_before));
    if (expect_ok) begin
      check(arm_cycle == access_cycle, $sformatf("%s: arm pulse not in the access cycle", what));
      check(arm_slot_seen == slot && arm_lead_seen == 4'(lead), $sformatf(
            "%s: arm slot %0d lead %0d", what, arm_slot_seen, arm_lead_seen));
      err_expect(10'h000, {what, ": ERR after an accepted arm"});
    end else begin
      err_expect(10'h004, {what, ": ERR after a refused arm"});
    end
  endtask

  task automatic tx_state(input bit is_running, input bit active, input bit is_pending,
                          input int frames);
    txctl.running      = is_running;
    txctl.active_slot  = active;
    txctl.pending      = is_pending;
    txctl.chain_frames = 8'(frames);
    step();
  endtask

  // Slot 0 holds a memory-2 profile and slot 1 a memory-3 profile, so the
  // chain limit is 20 frames with slot 0 active and 28 with slot 1 active.
  task automatic test_arm();
    logic [31:0] data;
    bit          err;
    int          pulses_before;
    begin_test("arm_rules");
    prof_reference(0);
    prof_load_check(0, 0, "slot 0 for arm");
    prof_reference(3);
    prof_load_check(1, 0, "slot 1 for arm");

    // Memory 2 active
    tx_state(1, 0, 0, 20);
    arm_try(1, 8, TX_PATH, "legal arm");
    tx_state(0, 0, 0, 20);
    arm_try(1, 8, 0, "TX path not running");
    tx_state(1, 0, 0, 20);
    arm_try(0, 8, 0, "arm of the active slot");
    tx_state(1, 0, 1, 20);
    arm_try(1, 8, 0, "switch pending");
    tx_state(1, 0, 0, 20);
    arm_try(1, 7, 0, "lead 7");
    arm_try(1, 6, 0, "lead 6");
    arm_try(1, 0, 0, "lead 0");
    arm_try(1, 15, TX_PATH, "lead 15");
    tx_state(1, 0, 0, 12);
    arm_try(1, 8, TX_PATH, "memory 2, 12 frames and lead 8");
    tx_state(1, 0, 0, 11);
    arm_try(1, 8, 0, "memory 2, 11 frames and lead 8");
    arm_try(1, 9, TX_PATH, "memory 2, 11 frames and lead 9");
    tx_state(1, 0, 0, 5);
    arm_try(1, 15, TX_PATH, "memory 2, 5 frames and lead 15");
    tx_state(1, 0, 0, 0);
    arm_try(1, 15, 0, "memory 2, chain start and lead 15");
    tx_state(1, 0, 0, 255);
    arm_try(1, 8, TX_PATH, "memory 2, saturated frame count");
    arm_try(1, 7, 0, "memory 2, saturated frame count and lead 7");

    // Memory 3 active
    tx_state(1, 1, 0, 20);
    arm_try(0, 8, TX_PATH, "memory 3, 20 frames and lead 8");
    tx_state(1, 1, 0, 19);
    arm_try(0, 8, 0, "memory 3, 19 frames and lead 8");
    arm_try(0, 9, TX_PATH, "memory 3, 19 frames and lead 9");
    tx_state(1, 1, 0, 13);
    arm_try(0, 15, TX_PATH, "memory 3, 13 frames and lead 15");
    tx_state(1, 1, 0, 12);
    arm_try(0, 15, 0, "memory 3, 12 frames and lead 15");
    tx_state(1, 1, 0, 255);
    arm_try(0, 8, TX_PATH, "memory 3, saturated frame count");
    arm_try(0, 7, 0, "memory 3, saturated frame count and lead 7");

    // Slot not valid
    wr(entry_addr(1, 0, 0, 0), 32'h0);
    tx_state(1, 0, 0, 20);
    arm_try(1, 8, 0, "arm of an invalid slot");
    prof_reference(3);
    prof_load_check(1, 0, "slot 1 reload");

    // A frame start in the setup cycle lifts the frame count to 12
    tx_state(1, 0, 0, 11);
    clear_err();
    pulses_before = arm_pulses;
    txctl.frame_start = 1'b1;
    txctl.chain_frames = 8'd12;
    apb_begin(REG_ARM, 1'b1, 32'h0000_0801, 4'hF);
    txctl.frame_start = 1'b0;
    apb_finish(data, err);
    check(err == !TX_PATH && (arm_pulses - pulses_before) == int'(TX_PATH),
          "arm with a frame start in its setup cycle did not see the new frame count");

    // One in the access cycle comes too late for the arm
    quiet_inputs();
    idle(2);
    tx_state(1, 0, 0, 11);
    clear_err();
    pulses_before = arm_pulses;
    apb_begin(REG_ARM, 1'b1, 32'h0000_0801, 4'hF);
    txctl.frame_start  = 1'b1;
    txctl.chain_frames = 8'd12;
    apb_finish(data, err);
    txctl.frame_start = 1'b0;
    check(err && arm_pulses == pulses_before, "arm saw a frame start in its access cycle");
    err_expect(10'h004, "ERR after an arm refused at 11 frames");

    // A commit in the setup cycle makes the memory-3 slot active, whose
    // limit of 28 frames then applies
    quiet_inputs();
    idle(2);
    tx_state(1, 0, 1, 19);
    pulses_before      = arm_pulses;
    txctl.frame_start  = 1'b1;
    txctl.commit       = 1'b1;
    txctl.pending      = 1'b0;
    txctl.active_slot  = 1'b1;
    txctl.chain_frames = 8'd12;
    apb_begin(REG_ARM, 1'b1, 32'h0000_0F01, 4'hF);
    txctl.frame_start = 1'b0;
    txctl.commit      = 1'b0;
    apb_finish(data, err);
    check(err && arm_pulses == pulses_before,
          "arm of the new active slot in the commit cycle accepted");
    apb_begin(REG_ARM, 1'b1, 32'h0000_0F00, 4'hF);
    apb_finish(data, err);
    check(err && arm_pulses == pulses_before,
          "arm at 12 frames and lead 15 accepted under the new memory-3 chain");
    tx_state(1, 1, 0, 13);
    apb_begin(REG_ARM, 1'b1, 32'h0000_0F00, 4'hF);
    apb_finish(data, err);
    check(err == !TX_PATH && (arm_pulses - pulses_before) == int'(TX_PATH),
          "arm at 13 frames and lead 15 under the memory-3 chain");

    // The reverse commit brings back the limit of 20 frames
    quiet_inputs();
    idle(2);
    tx_state(1, 1, 1, 27);
    pulses_before      = arm_pulses;
    txctl.frame_start  = 1'b1;
    txctl.commit       = 1'b1;
    txctl.pending      = 1'b0;
    txctl.active_slot  = 1'b0;
    txctl.chain_frames = 8'd12;
    apb_begin(REG_ARM, 1'b1, 32'h0000_0801, 4'hF);
    txctl.frame_start = 1'b0;
    txctl.commit      = 1'b0;
    apb_finish(data, err);
    check(err == !TX_PATH && (arm_pulses - pulses_before) == int'(TX_PATH),
          "arm at 12 frames and lead 8 in the commit cycle of a memory-2 chain");
    quiet_inputs();
    idle(2);
    clear_err();
    end_test();
  endtask

  task automatic test_snapshot();
    logic [31:0] data;
    bit          err;
    begin_test("snapshot");
    for (int i = 0; i < NUM_CNT_WORDS; i++) cnt_live[i] = 32'h1000_0000 + 32'(i * 17 + SEED);
    for (int i = 0; i < HIST_BINS; i++) hist_live[i] = 32'h2000_0000 + 32'(i * 3 + SEED);
    take_pulses  = 0;
    clear_pulses = 0;

    // A take followed at once by reads returns the new words
    wr(REG_SNAP, 32'h1);
    check(take_pulses == 1 && clear_pulses == 0, "SNAP.TAKE did not give one take");
    check(take_cycle == access_cycle, "take not in the access cycle");
    for (int i = 0; i < NUM_CNT_WORDS; i++) begin
      rd_check(16'(32'h44 + 4 * i), 32'h1000_0000 + 32'(i * 17 + SEED), $sformatf("CNT[%0d]", i));
    end
    if (HISTOGRAM) begin
      for (int i = 0; i < HIST_BINS; i++) begin
        rd_check(16'(32'h100 + 4 * i), 32'h2000_0000 + 32'(i * 3 + SEED), $sformatf("HIST[%0d]", i
                 ));
      end
    end

    // Take and clear
    for (int i = 0; i < NUM_CNT_WORDS; i++) cnt_live[i] = 32'h3000_0000 + 32'(i);
    wr(REG_SNAP, 32'h3);
    check(take_pulses == 2 && clear_pulses == 1, "SNAP.TAKE with CLEAR did not give one clear");
    rd_check(16'h0044, 32'h3000_0000, "CNT[0] after take and clear");
    check(cnt_live[5] == 0, "live counters not cleared");
    wr(REG_SNAP, 32'h1);
    rd_check(16'h0048, 32'h0, "CNT[1] after a take of cleared counters");

    // Back-to-back take and read
    cnt_live[13] = 32'hCAFE_0013;
    apb_write(REG_SNAP, 32'h1, err);
    apb_read(16'h0078, data, err);
    check(data == 32'hCAFE_0013 && !err, $sformatf("CNT[13] read right after a take: 0x%08h", data
          ));

    // UPDATES is the last counter word
    cnt_live[14] = 32'hCAFE_0014;
    apb_write(REG_SNAP, 32'h1, err);
    apb_read(16'h007C, data, err);
    check(data == 32'hCAFE_0014 && !err, $sformatf("CNT[14] read right after a take: 0x%08h", data
          ));
    end_test();
  endtask

  task automatic test_c_header();
    logic [31:0] expected[$];
    begin_test("c_register_header");
    expected = '{
        32'(REG_ID),
        32'(REG_BUILD),
        32'(REG_CTRL),
        32'(REG_DEC),
        32'(REG_STATUS),
        32'(REG_ERR),
        32'(REG_IRQ_EN),
        32'(REG_PROF_CMD),
        32'(REG_PROF_STATUS),
        32'(REG_ARM),
        32'(REG_SNAP),
        32'(REG_CNT_BASE),
        32'(REG_CNT_BASE) + 4 * 13,
        32'h0000_007C,
        32'd15,
        EARLY_STOP,
        GATE_OPEN,
        32'(REG_HIST_BASE),
        32'(REG_SLOT_BASE),
        32'(REG_SLOT_BASE) + 32'(REG_SLOT_STRIDE),
        ID_VALUE,
        32'h3FF,
        32'h0305,
        32'h0901,
        32'h0101,
        32'h0001_00A5,
        32'h3,
        32'h37,
        32'hFF0F_3F7F,
        32'h0000_FF07,
        32'h5,
        32'(CAUSE_SHIFT),
        32'(CAUSE_MEMORY),
        32'(REG_SLOT_BASE) + 32'(SLOT_MEMORY),
        32'(REG_SLOT_BASE) + 32'(REG_SLOT_STRIDE) + 32'(SLOT_MEMORY),
        32'h3,
        32'(MIN_MEMORY),
        32'(MAX_MEMORY),
        32'(MIN_MEMORY),
        32'(NUM_MATS),
        32'(MIN_LEAD),
        32'(MAX_LEAD),
        32'(MIN_CHAIN_FRAMES_M2),
        32'(MIN_CHAIN_FRAMES_M3)
    };
    check(tb_header_count() == expected.size(), $sformatf(
          "header list has %0d values", tb_header_count()));
    foreach (expected[i]) begin
      check(32'(tb_header_value(i)) == expected[i], $sformatf(
            "header value %0d is 0x%08h, expected 0x%08h", i, tb_header_value(i), expected[i]));
    end
    for (int s = 0; s < 2; s++)
      for (int m = 0; m < NUM_MATS; m++)
        for (int j = 0; j < MAX_ROWS; j++)
          for (int c = 0; c < NUM_COLS; c++) begin
            if (16'(tb_header_entry(s, m, j, c)) != entry_addr(s, m, j, c)) begin
              check(0, $sformatf("SCW_SLOT_ENTRY(%0d, %0d, %0d, %0d) wrong", s, m, j, c));
            end
          end
    end_test();
  endtask

  task automatic test_early_stop_gate_open();
    begin_test("early_stop_and_gate_open");
    rd_check(REG_CTRL, 32'h0, "CTRL before GATE_OPEN");
    wr(REG_CTRL, GATE_OPEN);
    rd_check(REG_CTRL, GATE_OPEN, "CTRL.GATE_OPEN set");
    check(cfg.gate_open, "cfg gate open after a CTRL write");
    wr(REG_CTRL, 32'h0000_0003, 0, 4'b0001);
    rd_check(REG_CTRL, GATE_OPEN | 32'h3, "CTRL.GATE_OPEN kept by a byte-0 write");
    wr(REG_CTRL, 32'h0, 0, 4'b0010);
    rd_check(REG_CTRL, 32'h3, "CTRL.GATE_OPEN cleared by a byte-1 write");
    wr(REG_CTRL, GATE_OPEN | 32'hFFFF_FE00);
    rd_check(REG_CTRL, GATE_OPEN, "CTRL bits around GATE_OPEN");

    // Both fields return to zero with the block reset
    wr(REG_DEC, EARLY_STOP | 32'h0000_0001);
    check(cfg.early_stop, "cfg early stop before the reset");
    reset_block();
    rd_check(REG_CTRL, 32'h0, "CTRL after reset");
    rd_check(REG_DEC, dec_reset(), "DEC after reset");
    check(!cfg.early_stop && !cfg.gate_open, "cfg early stop and gate open after reset");
    end_test();
  endtask

  task automatic test_reset_mid_load();
    begin_test("reset_during_load");
    prof_reference(2);
    prof_write(0);
    wr(REG_PROF_CMD, 32'h100);
    idle(10);
    reset_block(2);
    check(!u_dut.load_busy, "load still busy after reset");
    rd_check(REG_PROF_STATUS, 32'h0, "PROF_STATUS after a reset during a load");
    rd_check(entry_addr(0, 0, 0, 0), 32'h0, "entry after reset");
    rd_check(memory_addr(0), 32'(MIN_MEMORY), "MEMORY after reset");
    idle(LOAD_CYCLES);
    check(cfg.slot_valid == 2'b00, "slot became valid after a reset during its load");
    end_test();
  endtask

  // ==========================================================================
  // Test order
  // ==========================================================================
  // Each test runs in a process of its own, which keeps every generated
  // function small enough to compile quickly.
  localparam int NUM_TESTS = 19;
  int test_turn = 0;

  initial begin
    wait (test_turn == 1);
    test_reset_values();
    test_turn++;
  end

  initial begin
    wait (test_turn == 2);
    test_first_cycle_after_reset();
    test_turn++;
  end

  initial begin
    wait (test_turn == 3);
    test_read_write_strobes();
    test_turn++;
  end

  initial begin
    wait (test_turn == 4);
    test_read_only_and_unlisted();
    test_turn++;
  end

  initial begin
    wait (test_turn == 5);
    test_command_strobes();
    test_turn++;
  end

  initial begin
    wait (test_turn == 6);
    test_err_irq();
    test_turn++;
  end

  initial begin
    wait (test_turn == 7);
    test_status();
    test_turn++;
  end

  initial begin
    wait (test_turn == 8);
    test_dec_range();
    test_turn++;
  end

  initial begin
    wait (test_turn == 9);
    test_reference_profiles();
    test_turn++;
  end

  initial begin
    wait (test_turn == 10);
    test_illegal_profiles();
    test_turn++;
  end

  initial begin
    wait (test_turn == 11);
    test_random_profiles();
    test_turn++;
  end

  initial begin
    wait (test_turn == 12);
    test_slot_protection();
    test_turn++;
  end

  initial begin
    wait (test_turn == 13);
    test_arm();
    test_turn++;
  end

  initial begin
    wait (test_turn == 14);
    test_snapshot();
    test_turn++;
  end

  initial begin
    wait (test_turn == 15);
    test_reset_mid_load();
    test_turn++;
  end

  initial begin
    wait (test_turn == 16);
    test_c_header();
    test_turn++;
  end

  initial begin
    wait (test_turn == 17);
    test_reload();
    test_turn++;
  end

  initial begin
    wait (test_turn == 18);
    test_memory_profiles();
    test_turn++;
  end

  initial begin
    wait (test_turn == 19);
    test_early_stop_gate_open();
    test_turn++;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int dummy;
    dummy = $urandom(SEED);
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    arm_pulses = 0;
    take_pulses = 0;
    clear_pulses = 0;
    busy_cycles = 0;
    valid_prev = '0;
    err_illegal_prev = 1'b0;
    cnt_live = '0;
    hist_live = '0;
    cnt_snap = '0;
    hist_snap = '0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    rst = 1'b1;
    quiet_inputs();
    repeat (4) step();
    rst = 1'b0;
    step();

    test_turn = 1;
    wait (test_turn == NUM_TESTS + 1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register tests failed");
    $finish;
  end

endmodule
