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

task automatic run_arm_test(string name, output bit found);
  found = 1;
  case (name)
    "arm_hold": test_arm_hold();
    default:    found = 0;
  endcase
endtask
