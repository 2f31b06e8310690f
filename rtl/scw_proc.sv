// ============================================================================
// scw_proc.sv : one check processor of the window decoder
// ============================================================================

module scw_proc
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    input logic            clk,
    input logic            rst,
          scw_cfg_if.unit  cfg,
          scw_proc_if.proc port
);

  // --------------------------------------------------------------------------
  // Pipeline stages, in cycles after the read
  // --------------------------------------------------------------------------
  localparam int ACC_STAGE = 5;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;
  // Write-back lanes are looked up again two cnp and three shifter stages early
  localparam int GATHER_STAGE = WB_STAGE - 5;

  // --------------------------------------------------------------------------
  // Lane tables
  // --------------------------------------------------------------------------
  function automatic logic update(input logic valid, input logic skip,
                                  input logic [ITER_W-1:0] iters);
    return valid && !skip && (iters > ITER_W'(PROC_INDEX));
  endfunction

  // Edges of masked matrices leave the lane table
  function automatic group_lanes_t active_lanes(input group_lanes_t lanes, input logic mask_b1,
                                                input logic mask_b2);
    group_lanes_t result;
    result = lanes;
    for (int l = 0; l < LANES; l++) begin
      if ((mask_b1 && lanes[l].mat == MAT_W'(1)) || (mask_b2 && lanes[l].mat == MAT_W'(2))) begin
        result[l].valid = 1'b0;
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Stage tags
  // --------------------------------------------------------------------------
  logic     [WB_STAGE:1]              tag_valid;
  logic     [WB_STAGE:1][PHASE_W-1:0] tag_phase;
  rb_desc_t [WB_STAGE:1]              tag_desc;

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[WB_STAGE-1:1], port.rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_phase <= {tag_phase[WB_STAGE-1:1], port.rd_phase};
    tag_desc  <= {tag_desc[WB_STAGE-1:1], port.rd_desc};
  end

  // --------------------------------------------------------------------------
  // Read and write-back lanes
  // --------------------------------------------------------------------------
  group_lanes_t rd_lanes;
  group_lanes_t wb_lanes;
  rb_desc_t     wb_desc;
  logic         wb_update;
  logic         wb_enable;

  assign wb_desc   = tag_desc[GATHER_STAGE];
  assign wb_update = update(wb_desc.valid, wb_desc.skip, wb_desc.iters);
  assign wb_enable = tag_valid[GATHER_STAGE] && wb_update;

  // Phases 6 and 7 never occur and read an empty table
  group_lanes_t [1:0][(1 << PHASE_W)-1:0] padded;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      padded[s] = '0;
      for (int k = 0; k < NUM_PHASES; k++) padded[s][k] = cfg.prof[s].lanes[k];
    end
    rd_lanes = active_lanes(padded[port.rd_desc.slot][port.rd_phase], port.rd_desc.mask_b1,
                            port.rd_desc.mask_b2);
    wb_lanes = active_lanes(padded[wb_desc.slot][tag_phase[GATHER_STAGE]], wb_desc.mask_b1,
                            wb_desc.mask_b2);
    for (int l = 0; l < LANES; l++) wb_lanes[l].valid = wb_lanes[l].valid && wb_enable;
  end

  // --------------------------------------------------------------------------
  // Permutation network
  // --------------------------------------------------------------------------
  post_t                  lane_post   [LANES][Z];
  group_lanes_t           delta_lanes;
  logic         [MSG_W:0] lane_delta  [LANES][Z];

  scw_perm u_perm (
      .clk        (clk),
      .rd_post    (port.rd_post),
      .rd_lanes   (rd_lanes),
      .lane_post  (lane_post),
      .delta_lanes(delta_lanes),
      .lane_delta (lane_delta),
      .wb_delta   (port.wb_delta)
  );

  // --------------------------------------------------------------------------
  // Check-node processor
  // --------------------------------------------------------------------------
  scw_cnp #(
      .PROC_INDEX(PROC_INDEX)
  ) u_cnp (
      .clk        (clk),
      .rst        (rst),
      .rd_valid   (port.rd_valid),
      .rd_phase   (port.rd_phase),
      .rd_lanes   (rd_lanes),
      .st_in      (port.st_in),
      .fwd_offset (tag_desc[1].offset),
      .lane_post  (lane_post),
      .acc_valid  (tag_valid[ACC_STAGE]),
      .acc_phase  (tag_phase[ACC_STAGE]),
      .wb_valid   (tag_valid[GATHER_STAGE]),
      .wb_phase   (tag_phase[GATHER_STAGE]),
      .wb_update  (wb_update),
      .wb_offset  (wb_desc.offset),
      .wb_lanes   (wb_lanes),
      .delta_lanes(delta_lanes),
      .lane_delta (lane_delta),
      .st_out     (port.st_out),
      .sat        (port.sat)
  );

  // --------------------------------------------------------------------------
  // Write-back strobe
  // --------------------------------------------------------------------------
  assign port.wb_valid = tag_valid[WB_STAGE] && update(
      tag_desc[WB_STAGE].valid, tag_desc[WB_STAGE].skip, tag_desc[WB_STAGE].iters
  );
  assign port.wb_phase = tag_phase[WB_STAGE];

endmodule
