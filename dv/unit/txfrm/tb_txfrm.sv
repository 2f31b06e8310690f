// ============================================================================
// tb_txfrm.sv : framer and encoder testbench against the model and frame rules
// ============================================================================

module tb_txfrm;
  import scw_pkg::*;

  import "DPI-C" function void tb_tx_init(
    input int z,
    input int index0,
    input int index1
  );
  import "DPI-C" function int tb_tx_memory(input int slot);
  import "DPI-C" function void tb_tx_rules_block(input bit [CLIENT_W-1:0] data);
  import "DPI-C" function void tb_tx_rules_reset();
  import "DPI-C" function void tb_tx_rules_word(
    input longint cycle,
    input bit [WORD_BITS-1:0] data,
    input int phase,
    input int pos,
    input int slot,
    input int term,
    input int rows,
    input int memory
  );
  import "DPI-C" function int tb_tx_rules_report(
    input int mem0,
    input int mem1
  );
  import "DPI-C" function int tb_tx_rows(input int slot);
  import "DPI-C" function void tb_tx_lane(
    input  int slot,
    input  int group,
    input  int lane,
    output int valid,
    output int mat,
    output int row,
    output int shift
  );
  import "DPI-C" function longint tb_tx_align_word();
  import "DPI-C" function void tb_tx_set_valid(
    input int slot,
    input int valid
  );
  import "DPI-C" function void tb_tx_start(
    input longint cycle,
    input int slot
  );
  import "DPI-C" function void tb_tx_reset();
  import "DPI-C" function void tb_tx_block(
    input longint cycle,
    input bit [CLIENT_W-1:0] data
  );
  import "DPI-C" function int tb_tx_arm(
    input longint cycle,
    input int slot,
    input int lead
  );
  import "DPI-C" function void tb_tx_check(
    input longint cycle,
    input int tx_valid,
    input bit [WORD_BITS-1:0] tx_data,
    input int running,
    input int active,
    input int pending,
    input int countdown,
    input int chain_frames,
    input int frame_start,
    input int start_refused,
    input int path_up,
    input int slot_ok
  );
  import "DPI-C" function longint tb_tx_next_frame_start(input longint cycle);
  import "DPI-C" function void tb_tx_fail(
    input longint cycle,
    input string  what
  );
  import "DPI-C" function void tb_tx_report(
    output int passed,
    output int failed,
    output longint blocks,
    output longint checked
  );

  logic clk;
  logic rst;

  scw_cfg_if cfg ();
  scw_axis_if s_axis ();
  scw_txctl_if ctl ();
  scw_txword_if info_word ();
  scw_txword_if coded_word ();
  scw_event_if ev ();

  logic [WORD_BITS-1:0] tx_data;
  logic                 tx_valid;

  scw_txfrm u_txfrm (
      .clk     (clk),
      .rst     (rst),
      .cfg     (cfg),
      .s_axis  (s_axis),
      .ctl     (ctl),
      .to_enc  (info_word),
      .from_enc(coded_word),
      .tx_data (tx_data),
      .tx_valid(tx_valid),
      .ev      (ev)
  );

  scw_enc u_enc (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .in (info_word),
      .out(coded_word)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Profiles
  // --------------------------------------------------------------------------
  task automatic load_slots();
    for (int s = 0; s < 2; s++) begin
      cfg.prof[s].memory    = MEM_W'(tb_tx_memory(s));
      cfg.prof[s].rows      = 3'(tb_tx_rows(s));
      cfg.prof[s].num_edges = '0;
      for (int k = 0; k < NUM_PHASES; k++) begin
        for (int l = 0; l < LANES; l++) begin
          int valid, mat, row, shift;
          tb_tx_lane(s, k, l, valid, mat, row, shift);
          cfg.prof[s].lanes[k][l] = '{
              valid: valid[0],
              mat: MAT_W'(mat),
              row: ROW_W'(row),
              shift: SHIFT_W'(shift)
          };
        end
      end
    end
  endtask

  // A slot released by a commit is overwritten at once, as a reload would, so
  // the chain that just ended must no longer depend on it.
  task automatic spoil_slot(int s);
    cfg.prof[s].rows   = (cfg.prof[s].rows == 3'd3) ? 3'd4 : 3'd3;
    cfg.prof[s].memory = (cfg.prof[s].memory == MEM_W'(3)) ? MEM_W'(2) : MEM_W'(3);
    for (int k = 0; k < NUM_PHASES; k++) begin
      for (int l = 0; l < LANES; l++) begin
        cfg.prof[s].lanes[k][l].shift = SHIFT_W'($urandom % Z);
        cfg.prof[s].lanes[k][l].row   = ROW_W'($urandom);
        cfg.prof[s].lanes[k][l].mat   = MAT_W'($urandom % 3);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Client source
  // --------------------------------------------------------------------------
  // The offered load is set per phase of the test, in percent of cycles.
  int                    load_percent;
  longint                cycle;
  bit                    started;
  bit     [CLIENT_W-1:0] block;

  function automatic bit [CLIENT_W-1:0] random_block();
    bit [CLIENT_W-1:0] data;
    for (int i = 0; i < CLIENT_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  // --------------------------------------------------------------------------
  // Sampling edge
  // --------------------------------------------------------------------------
  bit path_up_q;
  int held_off;
  bit commit_seen;
  int committed_slot;

  always @(posedge clk) begin
    bit path_up;
    bit slot_ok;

    path_up = !rst && cfg.tx_en;
    slot_ok = cfg.slot_valid[cfg.tx_start_slot];

    if (!path_up) begin
      if (started) tb_tx_reset();
      tb_tx_rules_reset();
      started = 1'b0;
      if (s_axis.tready) tb_tx_fail(cycle, "tready high while the path is held");
    end else begin
      if (!path_up_q && !s_axis.tready)
        tb_tx_fail(cycle, "tready low in the first cycle after reset");
      if (!started && slot_ok) begin
        tb_tx_start(cycle, int'(cfg.tx_start_slot));
        started = 1'b1;
      end
    end
    path_up_q = path_up;
    commit_seen = ctl.commit;
    committed_slot = int'(ctl.active_slot);

    if (s_axis.tvalid && s_axis.tready) begin
      tb_tx_block(cycle, s_axis.tdata);
      tb_tx_rules_block(s_axis.tdata);
    end
    if (path_up && info_word.valid) begin
      tb_tx_rules_word(cycle, info_word.data, int'(info_word.phase), int'(info_word.pos),
                       int'(info_word.slot), int'(info_word.term),
                       int'(cfg.prof[info_word.slot].rows), int'(cfg.prof[info_word.slot].memory));
    end
    if (path_up && s_axis.tvalid && !s_axis.tready) held_off++;

    tb_tx_check(cycle, int'(tx_valid), tx_data, int'(ctl.running), int'(ctl.active_slot),
                int'(ctl.pending), int'(ctl.countdown), int'(ctl.chain_frames),
                int'(ctl.frame_start), int'(ctl.start_refused), int'(path_up), int'(slot_ok));
    cycle++;
  end

  // --------------------------------------------------------------------------
  // Falling edge: client offer and arm requests
  // --------------------------------------------------------------------------
  // The model rules on an arm in the cycle it is made, as the registers do,
  // and only an accepted arm reaches the framer.
  bit arm_request;
  longint arm_cycle;
  int arm_slot;
  int arm_lead;
  int arms_taken;
  int arms_refused;

  always @(negedge clk) begin
    if (s_axis.tvalid && !s_axis.tready) begin
      s_axis.tvalid <= 1'b1;
    end else if (($urandom % 100) < load_percent) begin
      block = random_block();
      s_axis.tvalid <= 1'b1;
      s_axis.tdata  <= block;
    end else begin
      s_axis.tvalid <= 1'b0;
    end

    if (commit_seen) begin
      spoil_slot(1 - committed_slot);
      commit_seen = 1'b0;
    end

    ctl.arm <= 1'b0;
    if (arm_request && cycle >= arm_cycle) begin
      arm_request = 1'b0;
      if (tb_tx_arm(cycle, arm_slot, arm_lead) != 0) begin
        arms_taken++;
        load_slots();
        ctl.arm      <= 1'b1;
        ctl.arm_slot <= arm_slot[0];
        ctl.arm_lead <= OH_COUNT_W'(arm_lead);
      end else begin
        arms_refused++;
      end
    end
  end

  // Arms in the cycle of the next frame start, which the arm rules see
  // after that frame start
  task automatic arm_at_frame_start(int slot, int lead);
    longint target;
    target = tb_tx_next_frame_start(cycle + 1);
    arm_slot    = slot;
    arm_lead    = lead;
    arm_cycle   = target;
    arm_request = 1'b1;
    while (arm_request) @(negedge clk);
    arm_cycle = 0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Requests an arm to the other slot in one frame of three, at a random
  // cycle of the frame, with a lead drawn from 6 to 16
  task automatic run_with_arms(int frames);
    for (int f = 0; f < frames; f++) begin
      int offset;
      offset = int'($urandom % WORDS_PER_FRAME);
      wait_cycles(offset);
      if (($urandom % 3) == 0) begin
        arm_request = 1'b1;
        arm_slot    = int'(!ctl.active_slot);
        arm_lead    = 6 + int'($urandom % 11);
      end
      wait_cycles(WORDS_PER_FRAME - offset);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int seed;
  int frames;
  int index0, index1;
  int taken_before;
  int bench_failed;
  int passed, failed;
  longint blocks, checked;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 30;
    if (!$value$plusargs("prof0=%d", index0)) index0 = 0;
    if (!$value$plusargs("prof1=%d", index1)) index1 = 1;
    void'($urandom(seed));
    tb_tx_init(Z, index0, index1);
    if (tb_tx_align_word() != longint'(ALIGN_WORD))
      $display("NOTE ALIGN_WORD of the package differs from the model's alignment word");
    cfg.tx_en         = 1'b0;
    cfg.rx_en         = 1'b0;
    cfg.tx_rst        = 1'b0;
    cfg.rx_rst        = 1'b0;
    cfg.tx_start_slot = 1'b0;
    cfg.slot_valid    = 2'b10;
    cfg.iters         = '0;
    cfg.offset        = '0;
    load_slots();
    ctl.arm       = 1'b0;
    ctl.arm_slot  = 1'b0;
    ctl.arm_lead  = '0;
    s_axis.tvalid = 1'b0;
    s_axis.tdata  = '0;
    s_axis.tuser  = 1'b0;
    arm_request   = 1'b0;
    arm_cycle     = 0;
    load_percent  = 0;
    cycle         = 0;
    started       = 1'b0;

    rst           = 1'b1;
    wait_cycles(4);
    rst = 1'b0;

    // Enabled with the start slot invalid: refused, blocks still taken
    cfg.tx_en    = 1'b1;
    load_percent = 50;
    wait_cycles(30);
    cfg.slot_valid = 2'b11;
    tb_tx_set_valid(0, 1);

    // Light, heavy and idle client, with switches
    run_with_arms(6);
    load_percent = 95;
    run_with_arms(10);
    load_percent = 0;
    run_with_arms(3);
    load_percent = 50;
    run_with_arms(frames);

    // A chain long enough for the frame count to saturate, then an arm in
    // the cycle of a frame start. A switch armed just before may restart the
    // count up to 16 frames in, so the wait is 280 frames.
    run_with_arms(frames);
    wait_cycles(280 * WORDS_PER_FRAME);
    if (ctl.chain_frames != 8'hFF) begin
      $display("FAIL chain frame count %0d after 280 frames", ctl.chain_frames);
      bench_failed++;
    end
    taken_before = arms_taken;
    arm_at_frame_start(int'(!ctl.active_slot), MIN_LEAD);
    if (arms_taken == taken_before) begin
      $display("FAIL the arm at a frame start was refused");
      bench_failed++;
    end
    run_with_arms(frames);

    // Reset in mid-frame, restart under the other slot
    wait_cycles(23);
    rst = 1'b1;
    load_slots();
    cfg.tx_start_slot = 1'b1;
    wait_cycles(3);
    rst = 1'b0;
    load_percent = 70;
    run_with_arms(frames);

    // Path disabled and enabled again
    wait_cycles(41);
    cfg.tx_en = 1'b0;
    load_slots();
    wait_cycles(5);
    cfg.tx_en = 1'b1;
    run_with_arms(frames);
    wait_cycles(2 * WORDS_PER_FRAME);

    tb_tx_report(passed, failed, blocks, checked);
    failed += bench_failed + tb_tx_rules_report(tb_tx_memory(0), tb_tx_memory(1));
    $display("%0d blocks framed, %0d line words checked, %0d arms taken, %0d refused", blocks,
             checked, arms_taken, arms_refused);
    $display("%0d cycles of backpressure", held_off);
    if (held_off == 0) begin
      $display("FAIL the client was never held off");
      failed++;
    end
    if (arms_taken < 2) begin
      $display("FAIL too few switches were exercised");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "framer test failed");
    $finish;
  end

endmodule
