// ============================================================================
// m19_miter.sv : satisfied flag of original and faulted cnp
// ============================================================================

module m19_miter
  import scw_pkg::*;
(
    input logic                              clk,
    input logic                              rst,
    input logic                              slot_valid,
    input group_lanes_t                      rd_lanes,
    input rb_state_t                         st_in,
    input logic         [      OFFSET_W-1:0] fwd_offset,
    input post_t        [LANES-1:0][Z-1:0]   lane_post_in,
    input logic                              wb_update,
    input logic         [      OFFSET_W-1:0] wb_offset,
    input group_lanes_t                      wb_lanes
);

  localparam int ACC_STAGE    = 5;
  localparam int WB_STAGE     = 2 * NUM_PHASES + WB_LAG;
  localparam int GATHER_STAGE = WB_STAGE - 5;

  // --------------------------------------------------------------------------
  // Slot timer
  // --------------------------------------------------------------------------
  // A slot is read whole, phases 0 to 5 in consecutive cycles, and its valid
  // is taken at phase 0 and held to phase 5.
  logic [PHASE_W-1:0] rd_phase;
  logic               held_valid;
  logic               rd_valid;

  assign rd_valid = (rd_phase == '0) ? slot_valid : held_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_phase   <= '0;
      held_valid <= 1'b0;
    end else begin
      rd_phase   <= (rd_phase == PHASE_W'(NUM_PHASES - 1)) ? '0 : rd_phase + 1'b1;
      held_valid <= rd_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Stage tags
  // --------------------------------------------------------------------------
  // Same delay line and taps as the processor that holds the cnp
  logic [WB_STAGE:1]              tag_valid;
  logic [WB_STAGE:1][PHASE_W-1:0] tag_phase;

  always_ff @(posedge clk) begin
    if (rst) tag_valid <= '0;
    else tag_valid <= {tag_valid[WB_STAGE-1:1], rd_valid};
    tag_phase <= {tag_phase[WB_STAGE-1:1], rd_phase};
  end

  // --------------------------------------------------------------------------
  // Original and faulted units
  // --------------------------------------------------------------------------
  post_t lane_post[LANES][Z];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int z = 0; z < Z; z++) lane_post[l][z] = lane_post_in[l][z];
    end
  end

  group_lanes_t           gold_delta_lanes;
  group_lanes_t           gate_delta_lanes;
  logic         [MSG_W:0] gold_lane_delta [LANES][Z];
  logic         [MSG_W:0] gate_lane_delta [LANES][Z];
  rb_state_t              gold_st_out;
  rb_state_t              gate_st_out;
  logic                   gold_sat;
  logic                   gate_sat;

  scw_cnp #(
      .PROC_INDEX(1)
  ) u_gold (
      .clk        (clk),
      .rst        (rst),
      .rd_valid   (rd_valid),
      .rd_phase   (rd_phase),
      .rd_lanes   (rd_lanes),
      .st_in      (st_in),
      .fwd_offset (fwd_offset),
      .lane_post  (lane_post),
      .acc_valid  (tag_valid[ACC_STAGE]),
      .acc_phase  (tag_phase[ACC_STAGE]),
      .wb_valid   (tag_valid[GATHER_STAGE]),
      .wb_phase   (tag_phase[GATHER_STAGE]),
      .wb_update  (wb_update),
      .wb_offset  (wb_offset),
      .wb_lanes   (wb_lanes),
      .delta_lanes(gold_delta_lanes),
      .lane_delta (gold_lane_delta),
      .st_out     (gold_st_out),
      .sat        (gold_sat)
  );

  scw_cnp_mutant #(
      .PROC_INDEX(1)
  ) u_gate (
      .clk        (clk),
      .rst        (rst),
      .rd_valid   (rd_valid),
      .rd_phase   (rd_phase),
      .rd_lanes   (rd_lanes),
      .st_in      (st_in),
      .fwd_offset (fwd_offset),
      .lane_post  (lane_post),
      .acc_valid  (tag_valid[ACC_STAGE]),
      .acc_phase  (tag_phase[ACC_STAGE]),
      .wb_valid   (tag_valid[GATHER_STAGE]),
      .wb_phase   (tag_phase[GATHER_STAGE]),
      .wb_update  (wb_update),
      .wb_offset  (wb_offset),
      .wb_lanes   (wb_lanes),
      .delta_lanes(gate_delta_lanes),
      .lane_delta (gate_lane_delta),
      .st_out     (gate_st_out),
      .sat        (gate_sat)
  );

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------
  // The flag is compared from the first reset on, because both copies start
  // with unrelated register contents.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  always_comb begin
    if (reset_seen) assert (gold_sat == gate_sat);
  end

endmodule
