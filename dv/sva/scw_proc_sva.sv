// ============================================================================
// scw_proc_sva.sv : processor schedule, gating and write-back assertions
// ============================================================================

module scw_proc_sva
  import scw_pkg::*;
#(
    parameter  int PROC_INDEX = 0,
    localparam int GROUPS     = 11,
    localparam int LINES      = 5
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        rd_valid,
    input logic         [ PHASE_W-1:0] rd_phase,
    input rb_desc_t                    rd_desc,
    input logic                        wb_valid,
    input logic         [ PHASE_W-1:0] wb_phase,
    input delta_word_t  [NUM_MATS-1:0] wb_delta,
    input logic                        sat,
    input rb_rows_t                    prev_rows,
    input rb_rows_t                    next_rows,
    input phase_signs_t                next_signs,
    // Gate enables in group order, the test enable and the copy loads
    input logic         [  GROUPS-1:0] gate,
    input logic                        test_enable,
    input logic                        scan_en,
    input logic                        gate_open,
    input logic                        hold_load,
    input logic                        new_load,
    input logic                        out_load,
    input logic                        link_load,
    // Delay-line enables in line order
    input logic         [   LINES-1:0] line_enable
);

  // --------------------------------------------------------------------------
  // Stages, in cycles after the read
  // --------------------------------------------------------------------------
  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int LAST_PROC = N_PROC - 1;
  localparam int HOLD_STAGE = NUM_PHASES;
  localparam int NEW_STAGE = NUM_PHASES + 2;
  localparam int LOOKUP_STAGE = 2 * NUM_PHASES;
  localparam int MSG_STAGE = LOOKUP_STAGE + 1;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;
  localparam int LINK_STAGE = 3 * NUM_PHASES;
  localparam int LAST_STAGE = LINK_STAGE - 1;
  localparam logic [NUM_MATS-1:0] MASK_B3_ALONE = 4'b1000;

  // Stage groups, each behind one clock gate
  localparam int G_READ = 0;
  localparam int G_CHECK = 1;
  localparam int G_ACC = 2;
  localparam int G_HOLD = 3;
  localparam int G_NEW = 4;
  localparam int G_OUT = 5;
  localparam int G_LINK = 6;
  localparam int G_MSG = 7;
  localparam int G_DELTA = 8;
  localparam int G_BACK = 9;
  localparam int G_SUM = 10;

  // Delay-line ports
  localparam int L_OLD_WRITE = 0;
  localparam int L_NEW_WRITE = 1;
  localparam int L_LINE_READ = 2;
  localparam int L_LINK_WRITE = 3;
  localparam int L_LINK_READ = 4;

  // Processor 0 has no hold group and no old line, the last no link
  localparam logic [GROUPS-1:0] GROUP_BUILT = {
    4'b1111, PROC_INDEX != LAST_PROC, 2'b11, PROC_INDEX != 0, 3'b111
  };
  localparam logic [LINES-1:0] LINE_BUILT = {
    {2{PROC_INDEX != LAST_PROC}}, 2'b11, PROC_INDEX != 0
  };

  // --------------------------------------------------------------------------
  // Cycles since reset
  // --------------------------------------------------------------------------
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled <= 0;
    end else if (settled < LINK_STAGE) begin
      settled <= settled + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Words in flight
  // --------------------------------------------------------------------------
  // A reset drops every word in flight, so the read and update history is
  // cleared with it.
  logic                                read_now;
  logic [  LINK_STAGE:1]               valid_line;
  logic [  LINK_STAGE:1]               read_line;
  logic [    WB_STAGE:1]               stop_desc_line;
  logic [LOOKUP_STAGE:1]               early_line;
  logic [LOOKUP_STAGE:1]               prev_sat_line;
  logic [  LINK_STAGE:1][ PHASE_W-1:0] phase_line;
  logic [    WB_STAGE:1][NUM_MATS-1:0] mask_line;

  assign read_now = rd_valid && rd_desc.valid && !rd_desc.skip && !rd_desc.stop &&
                    (rd_desc.iters > ITER_W'(PROC_INDEX));

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_line     <= '0;
      read_line      <= '0;
      stop_desc_line <= '0;
    end else begin
      valid_line     <= {valid_line[LINK_STAGE-1:1], rd_valid};
      read_line      <= {read_line[LINK_STAGE-1:1], read_now};
      stop_desc_line <= {stop_desc_line[WB_STAGE-1:1], rd_valid && rd_desc.valid && rd_desc.stop};
    end
    early_line    <= {early_line[LOOKUP_STAGE-1:1], rd_desc.early_stop};
    prev_sat_line <= {prev_sat_line[LOOKUP_STAGE-1:1], rd_desc.prev_sat};
    phase_line    <= {phase_line[LINK_STAGE-1:1], rd_phase};
    mask_line     <= {
      mask_line[WB_STAGE-1:1], {rd_desc.mask_b3, rd_desc.mask_b2, rd_desc.mask_b1, 1'b0}
    };
  end

  // --------------------------------------------------------------------------
  // Stop and update
  // --------------------------------------------------------------------------
  // The satisfied flag of a row block stands at the port while its words
  // pass the lookup stage, so the stop is judged there.
  logic                           stop_here;
  logic [LAST_STAGE:LOOKUP_STAGE] update_line;
  logic [  WB_STAGE:LOOKUP_STAGE] stopped_line;

  assign stop_here = read_line[LOOKUP_STAGE] && early_line[LOOKUP_STAGE] &&
                     prev_sat_line[LOOKUP_STAGE] && sat;
  assign update_line[LOOKUP_STAGE] = read_line[LOOKUP_STAGE] && !stop_here;
  assign stopped_line[LOOKUP_STAGE] = stop_here;

  always_ff @(posedge clk) begin
    if (rst) begin
      update_line[LAST_STAGE:LOOKUP_STAGE+1] <= '0;
      stopped_line[WB_STAGE:LOOKUP_STAGE+1]  <= '0;
    end else begin
      update_line[LAST_STAGE:LOOKUP_STAGE+1] <= update_line[LAST_STAGE-1:LOOKUP_STAGE];
      stopped_line[WB_STAGE:LOOKUP_STAGE+1]  <= stopped_line[WB_STAGE-1:LOOKUP_STAGE];
    end
  end

  // --------------------------------------------------------------------------
  // Expected clocking
  // --------------------------------------------------------------------------
  logic [GROUPS-1:0] take;
  logic [ LINES-1:0] line_expected;
  logic              hold_expected;
  logic              new_expected;
  logic              out_expected;
  logic              link_expected;

  assign hold_expected = read_line[HOLD_STAGE] && (phase_line[HOLD_STAGE] == '0);
  assign new_expected = read_line[NEW_STAGE] && (phase_line[NEW_STAGE] == '0);
  assign out_expected = update_line[LOOKUP_STAGE] && (phase_line[LOOKUP_STAGE] == '0);
  assign link_expected = update_line[MSG_STAGE] &&
                         (phase_line[MSG_STAGE] == PHASE_W'(LAST_PHASE));

  always_comb begin
    take[G_READ]  = read_now;
    take[G_CHECK] = read_line[1];
    take[G_ACC]   = read_line[2];
    take[G_HOLD]  = hold_expected;
    take[G_NEW]   = new_expected;
    take[G_OUT]   = out_expected;
    take[G_LINK]  = link_expected;
    take[G_MSG]   = update_line[LOOKUP_STAGE];
    take[G_DELTA] = update_line[MSG_STAGE];
    take[G_BACK]  = update_line[MSG_STAGE+1];
    take[G_SUM]   = update_line[MSG_STAGE+2];

    line_expected[L_OLD_WRITE]  = read_line[1];
    line_expected[L_NEW_WRITE]  = read_line[2];
    line_expected[L_LINE_READ]  = update_line[LOOKUP_STAGE];
    line_expected[L_LINK_WRITE] = update_line[MSG_STAGE];
    line_expected[L_LINK_READ]  = update_line[LAST_STAGE];
  end

  // --------------------------------------------------------------------------
  // Read schedule
  // --------------------------------------------------------------------------
  a_phase_range :
  assert property (@(posedge clk) disable iff (rst) rd_valid |-> rd_phase < PHASE_W'(NUM_PHASES));

  // The step within a slot is checked by scw_proc_read_sva, which also sees
  // the flush that may cut a slot short.
  a_slot_wrap :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_phase == PHASE_W'(LAST_PHASE) |=> !rd_valid || rd_phase == '0);

  a_slot_start :
  assert property (@(posedge clk) disable iff (rst) !rd_valid ##1 rd_valid |-> rd_phase == '0);

  // Slots follow the slot timer, so a flush shortens a slot but never
  // brings the next one forward.
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_phase == '0 |=> !(rd_valid && rd_phase == '0) [* NUM_PHASES - 1]);

  a_slot_inputs_held :
  assert property (@(posedge clk) disable iff (rst) rd_valid && rd_phase != '0 |-> $stable(
      rd_desc
  ));

  // The received rows stand from the cycle after the read of phase 0 to the
  // cycle after the read of phase 5.
  if (PROC_INDEX != 0) begin : g_received
    a_link_rows_held :
    assert property (@(posedge clk) disable iff (rst)
        valid_line[1] && phase_line[1] != '0 |-> $stable(
        prev_rows
    ));
  end

  // --------------------------------------------------------------------------
  // Clock gates and delay lines
  // --------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    if (GROUP_BUILT[g]) begin : g_built
      a_stage_clocked :
      assert property (@(posedge clk) disable iff (rst) take[g] |-> gate[g] || test_enable);

      a_stage_idle :
      assert property (@(posedge clk) disable iff (rst) gate[g] |-> take[g]);
    end
  end

  for (genvar l = 0; l < LINES; l++) begin : g_line
    if (LINE_BUILT[l]) begin : g_built
      a_line_enable :
      assert property (@(posedge clk) disable iff (rst) line_enable[l] == line_expected[l]);
    end
  end

  // Each copy register takes exactly the row blocks that reach it
  a_hold_load :
  assert property (@(posedge clk) disable iff (rst) PROC_INDEX == 0 || hold_load == hold_expected);
  a_new_load :
  assert property (@(posedge clk) disable iff (rst) new_load == new_expected);
  a_out_load :
  assert property (@(posedge clk) disable iff (rst) out_load == out_expected);
  a_link_load :
  assert property (@(posedge clk) disable iff (rst)
      PROC_INDEX == LAST_PROC || link_load == link_expected);

  // A row block that is stopped or over the iteration count opens no gate
  a_stopped_unread :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_desc.stop |-> !gate[G_READ] ##1 !gate[G_CHECK] ##1 !gate[G_ACC]);

  a_iters_idle :
  assert property (@(posedge clk) disable iff (rst)
      rd_valid && rd_desc.iters <= ITER_W'(PROC_INDEX) |-> !gate[G_READ] ##1 !gate[G_CHECK]);

  // --------------------------------------------------------------------------
  // Write-back
  // --------------------------------------------------------------------------
  a_wb_schedule :
  assert property (@(posedge clk) disable iff (rst) wb_valid == update_line[WB_STAGE]);

  a_wb_phase :
  assert property (@(posedge clk) disable iff (rst)
      settled >= WB_STAGE && wb_valid |-> wb_phase == phase_line[WB_STAGE]);

  a_wb_stopped :
  assert property (@(posedge clk) disable iff (rst)
      stopped_line[WB_STAGE] || stop_desc_line[WB_STAGE] |-> !wb_valid);

  // The word passed the message, delta, inverse-shift and sum groups
  a_wb_gated :
  assert property (@(posedge clk) disable iff (rst)
      wb_valid |-> $past(
      gate[G_SUM]
  ) && $past(
      gate[G_BACK], 2
  ) && $past(
      gate[G_DELTA], 3
  ) && $past(
      gate[G_MSG], 4
  ));

  // A masked matrix reaches no position, so its write-back word stays zero.
  for (genvar m = 1; m < NUM_MATS; m++) begin : g_masked
    a_masked_quiet :
    assert property (@(posedge clk) disable iff (rst)
        settled >= WB_STAGE && wb_valid && mask_line[WB_STAGE][m] |-> ~|wb_delta[m]);
  end

  // --------------------------------------------------------------------------
  // Satisfied flag and outgoing state
  // --------------------------------------------------------------------------
  logic sat_new;

  assign sat_new = valid_line[LOOKUP_STAGE] && (phase_line[LOOKUP_STAGE] == '0);

  a_sat_held :
  assert property (@(posedge clk) disable iff (rst) settled >= LOOKUP_STAGE && !sat_new |-> $stable(
      sat
  ));

  a_sat_unread :
  assert property (@(posedge clk) disable iff (rst) sat_new && !read_line[LOOKUP_STAGE] |-> !sat);

  // Only an updated row block is passed on. The last processor passes
  // nothing on.
  if (PROC_INDEX != LAST_PROC) begin : g_link
    a_link_rows_stable :
    assert property (@(posedge clk) disable iff (rst)
        settled >= LINK_STAGE && !link_expected |=> $stable(
        next_rows
    ));

    a_link_signs_stable :
    assert property (@(posedge clk) disable iff (rst)
        settled >= LINK_STAGE && !update_line[LAST_STAGE] |=> $stable(
        next_signs
    ));
  end

  if (PROC_INDEX == LAST_PROC) begin : g_last
    a_last_quiet :
    assert property (@(posedge clk) disable iff (rst) ~|next_rows && ~|next_signs);

    // verilator lint_off UNUSEDSIGNAL
    logic unused_last;
    assign unused_last = ^{
      line_enable[L_LINK_READ:L_LINK_WRITE], line_expected[L_LINK_READ:L_LINK_WRITE]
    };
    // verilator lint_on UNUSEDSIGNAL
  end

  // Processor 0 reads no link and has no old line
  if (PROC_INDEX == 0) begin : g_first
    // verilator lint_off UNUSEDSIGNAL
    logic unused_first;
    assign unused_first = ^{prev_rows, line_enable[L_OLD_WRITE], line_expected[L_OLD_WRITE]};
    // verilator lint_on UNUSEDSIGNAL
  end

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  // Either test input holds every gate open, GATE_OPEN from the cycle after
  // it is written
  a_forced_open :
  assert property (@(posedge clk) disable iff (rst)
      ##1 (scan_en || $past(gate_open)) |-> test_enable);
  a_forced_only :
  assert property (@(posedge clk) disable iff (rst)
      ##1 test_enable |-> scan_en || $past(gate_open));
  a_reset_closed :
  assert property (@(posedge clk) $fell(rst) |-> test_enable == scan_en);

  c_update :
  cover property (@(posedge clk) disable iff (rst) wb_valid && wb_phase == '0);
  c_idle :
  cover property (@(posedge clk) disable iff (rst) rd_valid && rd_phase == '0 && !read_now);
  c_stop :
  cover property (@(posedge clk) disable iff (rst) stop_here && phase_line[LOOKUP_STAGE] == '0);
  c_stopped_descriptor :
  cover property (@(posedge clk) disable iff (rst) rd_valid && rd_phase == '0 && rd_desc.stop);
  c_forced_open :
  cover property (@(posedge clk) disable iff (rst) test_enable && !gate[G_READ] && !take[G_READ]);
  c_write_back :
  cover property (@(posedge clk) disable iff (rst) wb_valid && |wb_delta);
  c_b3_write_back :
  cover property (@(posedge clk) disable iff (rst) wb_valid && |wb_delta[3]);
  c_b3_masked_alone :
  cover property (@(posedge clk) disable iff (rst)
      wb_valid && mask_line[WB_STAGE] == MASK_B3_ALONE);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst)
      wb_valid && wb_phase == PHASE_W'(LAST_PHASE) ##1 wb_valid);

endmodule

bind scw_proc scw_proc_sva #(
    .PROC_INDEX(PROC_INDEX)
) u_proc_sva (
    .clk        (clk),
    .rst        (rst),
    .rd_valid   (port.rd_valid),
    .rd_phase   (port.rd_phase),
    .rd_desc    (port.rd_desc),
    .wb_valid   (port.wb_valid),
    .wb_phase   (port.wb_phase),
    .wb_delta   (port.wb_delta),
    .sat        (port.sat),
    .prev_rows  (prev.rows),
    .next_rows  (next.rows),
    .next_signs (next.signs),
    .gate       ({
      gate_sum,
      gate_back,
      gate_delta,
      gate_msg,
      gate_link,
      gate_out,
      gate_new,
      gate_hold,
      gate_acc,
      gate_check,
      gate_read
    }),
    .test_enable(test_enable),
    .scan_en    (scan_en),
    .gate_open  (cfg.gate_open),
    .hold_load  (hold_load),
    .new_load   (new_load),
    .out_load   (out_load),
    .link_load  (link_load),
    .line_enable({link_read, link_write, line_read, new_write, old_write})
);

// ============================================================================
// Read port as seen with the window flush
// ============================================================================
// The processor has no flush port, so its read schedule is checked where
// the window memory drives the read ports and takes the flush.
/* verilator lint_off DECLFILENAME */
module scw_proc_read_sva
  import scw_pkg::*;
(
    input logic               clk,
    input logic               rst,
    input logic               flush,
    input logic               rd_valid[N_PROC],
    input logic [PHASE_W-1:0] rd_phase[N_PROC]
);

  localparam int LAST_PHASE = NUM_PHASES - 1;

  for (genvar i = 0; i < N_PROC; i++) begin : g_proc
    logic               valid;
    logic [PHASE_W-1:0] phase;
    logic               step_due;
    logic [PHASE_W-1:0] phase_due;
    logic               flush_q;

    assign valid = rd_valid[i];
    assign phase = rd_phase[i];

    // The previous phase is kept in registers, because the simulator
    // evaluated $past wrongly inside this loop.
    always_ff @(posedge clk) begin
      step_due  <= !rst && valid && phase != PHASE_W'(LAST_PHASE) && !flush;
      phase_due <= phase + 1'b1;
      flush_q   <= !rst && flush;
    end

    // A read runs to its last phase unless a flush clears its record
    a_phase_step :
    assert property (@(posedge clk) disable iff (rst) step_due |-> valid && phase == phase_due);

    a_flush_ends_read :
    assert property (@(posedge clk) disable iff (rst) flush_q |-> !valid);

    c_flush_cut :
    cover property (@(posedge clk) disable iff (rst) valid && phase != PHASE_W'(LAST_PHASE) && flush);
  end

endmodule
/* verilator lint_on DECLFILENAME */

bind scw_dec scw_proc_read_sva u_proc_read_sva (
    .clk     (clk),
    .rst     (rst),
    .flush   (entry.flush),
    .rd_valid(rd_valid),
    .rd_phase(rd_phase)
);
