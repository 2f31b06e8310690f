// ============================================================================
// scw_proc_ctl.sv : check processor stage tags and enables
// ============================================================================

module scw_proc_ctl
  import scw_pkg::*;
#(
    parameter  int PROC_INDEX = 0,
    localparam int MSG_STAGE  = 2 * NUM_PHASES + 1,
    localparam int WB_STAGE   = 2 * NUM_PHASES + WB_LAG
) (
    input  logic                                clk,
    input  logic                                rst,
    // Read port
    input  logic                                rd_valid,
    input  logic     [PHASE_W-1:0]              rd_phase,
    input  rb_desc_t                            rd_desc,
    // Read parity of every check zero, valid in the new-rows load cycle
    input  logic                                satisfied,
    // Descriptors and phases along the pipeline
    output logic     [ WB_STAGE:1][PHASE_W-1:0] tag_phase,
    output rb_desc_t [MSG_STAGE:1]              tag_desc,
    // Load enables of the row-part copies
    output logic                                hold_load,
    output logic                                new_load,
    output logic                                out_load,
    output logic                                link_load,
    // Delay-line enables
    output logic                                old_write,
    output logic                                new_write,
    output logic                                line_read,
    output logic                                link_write,
    output logic                                link_read,
    // Gate enables, one per stage group
    output logic                                gate_read,
    output logic                                gate_check,
    output logic                                gate_acc,
    output logic                                gate_hold,
    output logic                                gate_new,
    output logic                                gate_out,
    output logic                                gate_link,
    output logic                                gate_msg,
    output logic                                gate_delta,
    output logic                                gate_back,
    output logic                                gate_sum,
    // Results
    output logic                                sat,
    output logic                                wb_valid,
    output logic     [PHASE_W-1:0]              wb_phase
);

  // --------------------------------------------------------------------------
  // Stages, in cycles after the read
  // --------------------------------------------------------------------------
  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int CHECK_STAGE = 1;
  localparam int ACC_STAGE = 2;
  localparam int HOLD_STAGE = NUM_PHASES;
  localparam int NEW_STAGE = ACC_STAGE + NUM_PHASES;
  localparam int STOP_STAGE = NEW_STAGE + 1;
  localparam int SAT_STAGE = 2 * NUM_PHASES - 1;
  localparam int LOOKUP_STAGE = 2 * NUM_PHASES;
  localparam int DELTA_STAGE = MSG_STAGE + 1;
  localparam int BACK_STAGE = DELTA_STAGE + 1;
  localparam int LINK_STAGE = 3 * NUM_PHASES;
  localparam int LAST_STAGE = LINK_STAGE - 1;

  // --------------------------------------------------------------------------
  // Descriptor and phase tags
  // --------------------------------------------------------------------------
  logic [SAT_STAGE:1] tag_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[SAT_STAGE-1:1], rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_phase <= {tag_phase[WB_STAGE-1:1], rd_phase};
    tag_desc  <= {tag_desc[MSG_STAGE-1:1], rd_desc};
  end

  // --------------------------------------------------------------------------
  // Read and update tags
  // --------------------------------------------------------------------------
  // A row block is read up to the stop stage and updated after it, where the
  // satisfied result of the read is first known.
  logic                           read_now;
  logic                           stop_hit;
  logic [           STOP_STAGE:1] read_tag;
  logic [LAST_STAGE:STOP_STAGE+1] update_tag;
  logic                           sat_pending;

  assign read_now = rd_valid && rd_desc.valid && !rd_desc.skip && !rd_desc.stop
                    && (rd_desc.iters > ITER_W'(PROC_INDEX));

  assign stop_hit = read_tag[STOP_STAGE] && tag_desc[STOP_STAGE].early_stop
                    && tag_desc[STOP_STAGE].prev_sat && sat_pending;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_tag   <= '0;
      update_tag <= '0;
    end else begin
      read_tag   <= {read_tag[STOP_STAGE-1:1], read_now};
      update_tag <= {update_tag[LAST_STAGE-1:STOP_STAGE+1], read_tag[STOP_STAGE] && !stop_hit};
    end
  end

  // --------------------------------------------------------------------------
  // Satisfied flag
  // --------------------------------------------------------------------------
  // The flag of a row block that was not read is zero.
  logic sat_take;
  logic sat_load;

  assign sat_take = tag_valid[NEW_STAGE] && (tag_phase[NEW_STAGE] == '0);
  assign sat_load = tag_valid[SAT_STAGE] && (tag_phase[SAT_STAGE] == '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      sat_pending <= 1'b0;
      sat         <= 1'b0;
    end else begin
      if (sat_take) sat_pending <= read_tag[NEW_STAGE] && satisfied;
      if (sat_load) sat <= sat_pending;
    end
  end

  // --------------------------------------------------------------------------
  // Load enables
  // --------------------------------------------------------------------------
  assign hold_load  = read_tag[HOLD_STAGE] && (tag_phase[HOLD_STAGE] == '0);
  assign new_load   = read_tag[NEW_STAGE] && (tag_phase[NEW_STAGE] == '0);
  assign out_load   = update_tag[LOOKUP_STAGE] && (tag_phase[LOOKUP_STAGE] == '0);
  assign link_load  = update_tag[MSG_STAGE] && (tag_phase[MSG_STAGE] == PHASE_W'(LAST_PHASE));

  // --------------------------------------------------------------------------
  // Delay lines
  // --------------------------------------------------------------------------
  // Received signs enter the old line at the check stage and formed signs the
  // new line at the accumulator stage. Both are read for the write-back
  // messages, and the new line output feeds the link line.
  assign old_write  = read_tag[CHECK_STAGE];
  assign new_write  = read_tag[ACC_STAGE];
  assign line_read  = update_tag[LOOKUP_STAGE];
  assign link_write = update_tag[MSG_STAGE];
  assign link_read  = update_tag[LAST_STAGE];

  // --------------------------------------------------------------------------
  // Gate enables
  // --------------------------------------------------------------------------
  assign gate_read  = read_now;
  assign gate_check = read_tag[CHECK_STAGE];
  assign gate_acc   = read_tag[ACC_STAGE];
  assign gate_hold  = hold_load;
  assign gate_new   = new_load;
  assign gate_out   = out_load;
  assign gate_link  = link_load;
  assign gate_msg   = update_tag[LOOKUP_STAGE];
  assign gate_delta = update_tag[MSG_STAGE];
  assign gate_back  = update_tag[DELTA_STAGE];
  assign gate_sum   = update_tag[BACK_STAGE];

  // --------------------------------------------------------------------------
  // Write-back strobe
  // --------------------------------------------------------------------------
  assign wb_valid   = update_tag[WB_STAGE];
  assign wb_phase   = tag_phase[WB_STAGE];

endmodule
