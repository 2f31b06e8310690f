// ============================================================================
// scw_wmem_sva.sv : conveyor and exit assertions
// ============================================================================

// The segment and exit checkers bind to different modules, so both live here.
/* verilator lint_off DECLFILENAME */
module scw_wmem_seg_sva
  import scw_pkg::*;
#(
    parameter int SEG    = 0,
    parameter int STAGES = 3
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     flush,
    input logic      [ PHASE_W-1:0] phase,
    input logic                     rec_move,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     wb_valid,
    input logic      [ PHASE_W-1:0] wb_phase,
    input logic                     b3_valid,
    input logic      [ PHASE_W-1:0] b3_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input pos_tag_t                 tag_q    [STAGES],
    input rb_desc_t                 desc_q   [STAGES],
    input logic     [   UPD_W-1:0]  updates_q[STAGES],
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_desc_t                 in_desc,
    input logic                     sat
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic logic [PHASE_W-1:0] next_phase(logic [PHASE_W-1:0] value);
    return (int'(value) == NUM_PHASES - 1) ? '0 : value + 1'b1;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  // Checks start with the first reset, before which the state is random
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  default disable iff (rst || !reset_seen);

  // Local timer
  a_phase_range :
  assert property (int'(phase) < NUM_PHASES);
  a_rec_move :
  assert property (rec_move == (int'(phase) == NUM_PHASES - 1));

  // The write-back taps sit WB_LAG cycles after arrival, so the phase that
  // comes with a write-back must match the word under the tap
  if (SEG > 0) begin : g_wb
    // Satisfied flag of the previous processor holds over the slot
    a_proc_state_stable :
    assert property (in_desc.valid && phase != '0 |-> $stable(sat));

    a_wb_phase :
    assert property (wb_valid |-> int'(wb_phase) == (int'(phase) + NUM_PHASES - WB_LAG) % NUM_PHASES);
  end

  // The shared tap takes the B3 delta of processor SEG-2 for the same word
  if (SEG >= 2) begin : g_b3
    a_b3_phase :
    assert property (b3_valid |-> int'(b3_phase) == (int'(phase) + NUM_PHASES - WB_LAG) % NUM_PHASES);
    a_b3_same_word :
    assert property (b3_valid && wb_valid |-> b3_phase == wb_phase);
  end

  // Words move every cycle and records once per slot, so they stay together
  // only while the timer steps by one
  logic carrying;

  always_comb begin
    carrying = 1'b0;
    for (int m = 0; m < STAGES; m++) carrying = carrying || tag_q[m].valid;
  end

  a_step_while_carrying :
  assert property (carrying && $past(carrying) && !$past(rst) |-> phase == next_phase($past(phase)));

  // Records clear at once on loss of lock and move only at slot ends
  for (genvar m = 0; m < STAGES; m++) begin : g_rec
    a_flush :
    assert property (flush |=> !tag_q[m].valid && !desc_q[m].valid);
  end

  rb_desc_t rd_desc;

  assign rd_desc = desc_q[0];

  // ==========================================================================
  // Record flags
  // ==========================================================================
  // A stop holds from the processor that sets it to the exit, through the
  // stages of this segment and into the next.
  for (genvar m = 1; m < STAGES; m++) begin : g_stop_stage
    a_stop_held :
    assert property (rec_move && !flush && desc_q[m-1].stop |=> desc_q[m].stop);
  end

  if (SEG == 0) begin : g_entry_flags
    a_entry_flags_clear :
    assert property (rec_move && !flush |=> !desc_q[0].prev_sat && !desc_q[0].stop
                     && updates_q[0] == '0);
  end else begin : g_proc_flags
    logic read;

    assign read = in_desc.valid && !in_desc.skip && !in_desc.stop && (SEG - 1 < int'(in_desc.iters));

    a_stop_enters :
    assert property (rec_move && !flush && in_desc.stop |=> desc_q[0].stop);
    a_prev_sat_read :
    assert property (rec_move && !flush && !read |=> !desc_q[0].prev_sat);
    a_stop_needs_pair :
    assert property (rec_move && !flush && !in_desc.stop && !(in_desc.early_stop && in_desc.prev_sat)
                     |=> !desc_q[0].stop);
  end

  // A row block is updated at most once per processor it has passed
  for (genvar m = 0; m < STAGES; m++) begin : g_updates
    a_updates_bound :
    assert property (int'(updates_q[m]) <= SEG);
  end

  a_desc_stable :
  assert property (phase != '0 && !$past(flush) && $past(rd_desc.valid) |-> $stable(rd_desc))
  else $error("descriptor %h became %h in phase %0d", $past(rd_desc), rd_desc, phase);

endmodule
/* verilator lint_on DECLFILENAME */

module scw_wmem_sva
  import scw_pkg::*;
(
    input logic               clk,
    input logic               rst,
    input logic               flush,
    input logic               exit_valid,
    input logic [PHASE_W-1:0] exit_phase,
    input logic               exit_slot,
    input logic               pos_valid_q,
    input logic [        1:0] busy
);

  default clocking cb @(posedge clk);
  endclocking

  // Checks start with the first reset, before which the state is random
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  default disable iff (rst || !reset_seen);

  // Exit stops at once and statistics follow the exit by two cycles
  a_exit_flush :
  assert property (flush |=> !exit_valid);
  a_stat_delay :
  assert property (##3 pos_valid_q == $past(exit_valid && int'(exit_phase) == NUM_PHASES - 1, 3));

  // A valid exit word holds its slot in use for five more slots, while its
  // last client blocks leave the deframer
  localparam int RELEASE_CYCLES = 5 * NUM_PHASES;

  localparam int RELEASE_W = $clog2(RELEASE_CYCLES + 1);

  logic [RELEASE_W-1:0] release_q[2];

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rst) release_q[s] <= '0;
      else if (exit_valid && int'(exit_phase) == NUM_PHASES - 1 && int'(exit_slot) == s)
        release_q[s] <= RELEASE_W'(RELEASE_CYCLES);
      else if (release_q[s] != '0) release_q[s] <= release_q[s] - 1'b1;
    end
  end

  a_exit_busy :
  assert property (exit_valid && int'(exit_phase) == NUM_PHASES - 1 |=> busy != '0);
  for (genvar s = 0; s < 2; s++) begin : g_release
    a_release_hold :
    assert property (release_q[s] != '0 |-> busy[s]);
  end

endmodule

bind scw_wmem_seg scw_wmem_seg_sva #(
    .SEG   (SEG),
    .STAGES(STAGES)
) u_seg_sva (
    .clk      (clk),
    .rst      (rst),
    .flush    (flush),
    .phase    (phase),
    .rec_move (rec_move),
    .wb_valid (wb_valid),
    .wb_phase (wb_phase),
    .b3_valid (b3_valid),
    .b3_phase (b3_phase),
    .tag_q    (tag_q),
    .desc_q   (desc_q),
    .updates_q(updates_q),
    .in_desc  (in_desc),
    .sat      (sat)
);

bind scw_wmem scw_wmem_sva u_wmem_sva (
    .clk        (clk),
    .rst        (rst),
    .flush      (entry.flush),
    .exit_valid (exitp.valid),
    .exit_phase (exit_phase),
    .exit_slot  (exit_tag.slot),
    .pos_valid_q(pos_valid_q),
    .busy       (entry.busy)
);
