// ============================================================================
// scw_gate_formal.sv : processor gate enable and stop proof harness
// ============================================================================

module scw_gate_formal
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   rd_valid,
    input logic     [PHASE_W-1:0] rd_phase,
    input rb_desc_t               rd_desc,
    input logic                   satisfied
);

  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int HOLD_STAGE = NUM_PHASES;
  localparam int NEW_STAGE = NUM_PHASES + 2;
  localparam int STOP_STAGE = NEW_STAGE + 1;
  localparam int LOOKUP_STAGE = 2 * NUM_PHASES;
  localparam int MSG_STAGE = LOOKUP_STAGE + 1;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;
  localparam int LAST_STAGE = 3 * NUM_PHASES - 1;
  localparam int GROUPS = 11;
  localparam int LINES = 5;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic     [WB_STAGE:1][PHASE_W-1:0] tag_phase;
  rb_desc_t [MSG_STAGE:1]             tag_desc;
  logic                               hold_load;
  logic                               new_load;
  logic                               out_load;
  logic                               link_load;
  logic     [  LINES-1:0]             line_enable;
  logic     [ GROUPS-1:0]             gate;
  logic                               sat;
  logic                               wb_valid;
  logic     [PHASE_W-1:0]             wb_phase;

  scw_proc_ctl #(
      .PROC_INDEX(PROC_INDEX)
  ) u_ctl (
      .clk       (clk),
      .rst       (rst),
      .rd_valid  (rd_valid),
      .rd_phase  (rd_phase),
      .rd_desc   (rd_desc),
      .satisfied (satisfied),
      .tag_phase (tag_phase),
      .tag_desc  (tag_desc),
      .hold_load (hold_load),
      .new_load  (new_load),
      .out_load  (out_load),
      .link_load (link_load),
      .old_write (line_enable[0]),
      .new_write (line_enable[1]),
      .line_read (line_enable[2]),
      .link_write(line_enable[3]),
      .link_read (line_enable[4]),
      .gate_read (gate[0]),
      .gate_check(gate[1]),
      .gate_acc  (gate[2]),
      .gate_hold (gate[3]),
      .gate_new  (gate[4]),
      .gate_out  (gate[5]),
      .gate_link (gate[6]),
      .gate_msg  (gate[7]),
      .gate_delta(gate[8]),
      .gate_back (gate[9]),
      .gate_sum  (gate[10]),
      .sat       (sat),
      .wb_valid  (wb_valid),
      .wb_phase  (wb_phase)
  );

  // ==========================================================================
  // Read port rules
  // ==========================================================================
  logic                  init_q = 1'b1;
  logic                  rst_q;
  logic [NUM_PHASES-1:1] start_q;
  logic                  valid_q;
  logic [   PHASE_W-1:0] phase_q;
  rb_desc_t              desc_q;

  always @(posedge clk) begin
    init_q  <= 1'b0;
    rst_q   <= rst;
    start_q <= rst ? '0 : {start_q[NUM_PHASES-2:1], rd_valid && rd_phase == '0};
    valid_q <= rd_valid;
    phase_q <= rd_phase;
    desc_q  <= rd_desc;
  end

  // Phases run 0 to 5 and a slot starts at phase 0. A flush may end a slot
  // early, but the next slot starts no sooner than a full slot would end.
  // The descriptor is held over its slot.
  always_comb begin
    if (init_q) assume (rst);
    if (rd_valid) assume (rd_phase < PHASE_W'(NUM_PHASES));
    if (!init_q && !rst && !rst_q) begin
      if (rd_valid && valid_q) begin
        if (phase_q == PHASE_W'(LAST_PHASE)) assume (rd_phase == '0);
        else assume (rd_phase == phase_q + 1'b1);
      end
      if (rd_valid && !valid_q) assume (rd_phase == '0);
      if (rd_valid && rd_phase == '0) assume (start_q == '0);
      if (rd_valid && rd_phase != '0) assume (rd_desc == desc_q);
    end
  end

  // ==========================================================================
  // Expected work
  // ==========================================================================
  // Each word carries its read flag, phase and stop flags down a history of
  // its own. The satisfied result of a row block is taken with its phase-0
  // word at the new-rows stage and stands for the rest of its words.
  logic                             read_now;
  logic [LAST_STAGE:1]              read_line;
  logic [LAST_STAGE:1]              valid_line;
  logic [  WB_STAGE:1][PHASE_W-1:0] phase_line;
  logic [STOP_STAGE:1]              early_line;
  logic [STOP_STAGE:1]              prev_sat_line;
  logic [  WB_STAGE:1]              stop_desc_line;
  logic                             block_sat;
  logic                             stop_now;
  logic [LAST_STAGE:STOP_STAGE]     update_line;
  logic [  WB_STAGE:STOP_STAGE]     stopped_line;
  logic [LAST_STAGE:STOP_STAGE]     sat_line;

  assign read_now = rd_valid && rd_desc.valid && !rd_desc.skip && !rd_desc.stop &&
                    rd_desc.iters > ITER_W'(PROC_INDEX);
  assign stop_now = read_line[STOP_STAGE] && early_line[STOP_STAGE] &&
                    prev_sat_line[STOP_STAGE] && block_sat;
  assign update_line[STOP_STAGE] = read_line[STOP_STAGE] && !stop_now;
  assign stopped_line[STOP_STAGE] = stop_now;
  assign sat_line[STOP_STAGE] = read_line[STOP_STAGE] && block_sat;

  always @(posedge clk) begin
    phase_line    <= {phase_line[WB_STAGE-1:1], rd_phase};
    early_line    <= {early_line[STOP_STAGE-1:1], rd_desc.early_stop};
    prev_sat_line <= {prev_sat_line[STOP_STAGE-1:1], rd_desc.prev_sat};
    sat_line[LAST_STAGE:STOP_STAGE+1] <= sat_line[LAST_STAGE-1:STOP_STAGE];
    if (rst) begin
      read_line                            <= '0;
      valid_line                           <= '0;
      stop_desc_line                       <= '0;
      update_line[LAST_STAGE:STOP_STAGE+1] <= '0;
      stopped_line[WB_STAGE:STOP_STAGE+1]  <= '0;
      block_sat                            <= 1'b0;
    end else begin
      read_line      <= {read_line[LAST_STAGE-1:1], read_now};
      valid_line     <= {valid_line[LAST_STAGE-1:1], rd_valid};
      stop_desc_line <= {stop_desc_line[WB_STAGE-1:1], rd_valid && rd_desc.valid && rd_desc.stop};
      update_line[LAST_STAGE:STOP_STAGE+1] <= update_line[LAST_STAGE-1:STOP_STAGE];
      stopped_line[WB_STAGE:STOP_STAGE+1]  <= stopped_line[WB_STAGE-1:STOP_STAGE];
      if (valid_line[NEW_STAGE] && phase_line[NEW_STAGE] == '0) begin
        block_sat <= read_line[NEW_STAGE] && satisfied;
      end
    end
  end

  // Groups and delay-line ports in the order of the table of gated groups
  logic [GROUPS-1:0] take;
  logic [ LINES-1:0] line_expected;

  always_comb begin
    take[0]  = read_now;
    take[1]  = read_line[1];
    take[2]  = read_line[2];
    take[3]  = read_line[HOLD_STAGE] && phase_line[HOLD_STAGE] == '0;
    take[4]  = read_line[NEW_STAGE] && phase_line[NEW_STAGE] == '0;
    take[5]  = update_line[LOOKUP_STAGE] && phase_line[LOOKUP_STAGE] == '0;
    take[6]  = update_line[MSG_STAGE] && phase_line[MSG_STAGE] == PHASE_W'(LAST_PHASE);
    take[7]  = update_line[LOOKUP_STAGE];
    take[8]  = update_line[MSG_STAGE];
    take[9]  = update_line[MSG_STAGE+1];
    take[10] = update_line[MSG_STAGE+2];

    line_expected[0] = read_line[1];
    line_expected[1] = read_line[2];
    line_expected[2] = update_line[LOOKUP_STAGE];
    line_expected[3] = update_line[MSG_STAGE];
    line_expected[4] = update_line[LAST_STAGE];
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic checking;

  assign checking = !init_q && !rst;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    always_comb begin
      if (checking) begin
        stage_clocked : assert (!take[g] || gate[g]);
        stage_idle : assert (!gate[g] || take[g]);
      end
    end
  end

  for (genvar l = 0; l < LINES; l++) begin : g_line
    always_comb begin
      if (checking) line_enable_exact : assert (line_enable[l] == line_expected[l]);
    end
  end

  always_comb begin
    if (checking) begin
      hold_load_exact : assert (hold_load == take[3]);
      new_load_exact : assert (new_load == take[4]);
      out_load_exact : assert (out_load == take[5]);
      link_load_exact : assert (link_load == take[6]);
      wb_schedule : assert (wb_valid == update_line[WB_STAGE]);
      wb_stopped : assert (!(stopped_line[WB_STAGE] || stop_desc_line[WB_STAGE]) || !wb_valid);
      wb_phase_tag : assert (!wb_valid || wb_phase == phase_line[WB_STAGE]);
    end
  end

  // The flag of the row block whose words pass the lookup stage
  always_comb begin
    if (checking && valid_line[LOOKUP_STAGE]) sat_value : assert (sat == sat_line[LOOKUP_STAGE]);
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
  always_comb begin
    if (checking) begin
      write_back : cover (wb_valid && wb_phase == PHASE_W'(LAST_PHASE));
      stopped_here : cover (stopped_line[WB_STAGE] && phase_line[WB_STAGE] == PHASE_W'(LAST_PHASE));
      stopped_before : cover (stop_desc_line[WB_STAGE] && valid_line[WB_STAGE]);
      link_passed : cover (link_load && sat);
      held : cover (hold_load && read_line[LAST_STAGE]);
    end
  end

endmodule
