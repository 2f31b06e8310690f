// ============================================================================
// tb_ohp.sv : deframer testbench top
// ============================================================================

module tb_ohp;
  import scw_pkg::*;

  import "DPI-C" function void tb_lane(
    input  int slot,
    input  int group,
    input  int lane,
    output int valid,
    output int mat,
    output int row,
    output int shift
  );

  import "DPI-C" function int tb_rows(input int slot);

  import "DPI-C" function int tb_memory(input int slot);

  import "DPI-C" function int tb_drive(
    output bit reload,
    output bit rst,
    output bit clear,
    output bit valid,
    output int phase,
    output int tag_bits,
    output int desc_bits,
    output bit [WORD_BITS-1:0] hard,
    output bit [WORD_BITS-1:0] zero
  );

  import "DPI-C" function void tb_observe(
    input bit tvalid,
    input bit tuser,
    input bit [CLIENT_W-1:0] tdata,
    input bit arm,
    input bit arm_slot,
    input int arm_frame_idx,
    input bit uncorrectable,
    input bit uncorr_event,
    input bit rx_block,
    input bit rx_marked
  );

  import "DPI-C" function void tb_observe_hold(input int arm_pending);

  import "DPI-C" function int tb_finish(input int z);

  logic clk;
  logic rst;

  scw_cfg_if cfg ();
  scw_exit_if exitp ();
  scw_arm_if arm_port ();
  scw_axis_if m_axis ();
  scw_rxctl_if rxctl ();
  scw_event_if ev ();

  scw_ohp u_dut (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg),
      .exitp (exitp),
      .arm   (arm_port),
      .m_axis(m_axis),
      .rxctl (rxctl),
      .ev    (ev)
  );

  assign m_axis.tready   = 1'b1;
  assign exitp.hist_bin  = '0;
  assign exitp.updates   = '0;
  assign exitp.chan_sign = '0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Profiles
  // --------------------------------------------------------------------------
  task automatic load_profiles();
    for (int s = 0; s < 2; s++) begin
      cfg.prof[s] = '0;
      cfg.prof[s].memory = MEM_W'(tb_memory(s));
      cfg.prof[s].rows = 3'(tb_rows(s));
      for (int k = 0; k < NUM_PHASES; k++) begin
        for (int l = 0; l < LANES; l++) begin
          int valid, mat, row, shift;
          tb_lane(s, k, l, valid, mat, row, shift);
          cfg.prof[s].lanes[k][l].valid = valid[0];
          cfg.prof[s].lanes[k][l].mat   = MAT_W'(mat);
          cfg.prof[s].lanes[k][l].row   = ROW_W'(row);
          cfg.prof[s].lanes[k][l].shift = SHIFT_W'(shift);
        end
      end
    end
  endtask

  initial begin
    load_profiles();
    cfg.slot_valid = 2'b11;
  end

  // --------------------------------------------------------------------------
  // Stimulus and checks, once per cycle between edges
  // --------------------------------------------------------------------------
  initial begin
    bit                 done;
    bit                 next_reload;
    bit                 next_rst;
    bit                 next_clear;
    bit                 next_valid;
    int                 next_phase;
    int                 next_tag;
    int                 next_desc;
    bit [WORD_BITS-1:0] next_hard;
    bit [WORD_BITS-1:0] next_zero;
    done           = 1'b0;
    rst            = 1'b1;
    arm_port.clear = 1'b0;
    exitp.valid    = 1'b0;
    while (!done) begin
      @(negedge clk);
      tb_observe(m_axis.tvalid, m_axis.tuser, m_axis.tdata, arm_port.arm, arm_port.slot,
                 int'(arm_port.frame_idx), rxctl.uncorrectable, ev.uncorr_pos, ev.rx_block,
                 ev.rx_marked);
      if (tb_drive(
              next_reload,
              next_rst,
              next_clear,
              next_valid,
              next_phase,
              next_tag,
              next_desc,
              next_hard,
              next_zero
          ) == 0) begin
        done = 1'b1;
      end else begin
        if (next_reload) load_profiles();
        rst            = next_rst;
        arm_port.clear = next_clear;
        exitp.valid    = next_valid;
        exitp.phase    = PHASE_W'(next_phase);
        exitp.tag      = next_tag[$bits(pos_tag_t)-1:0];
        exitp.desc     = next_desc[$bits(rb_desc_t)-1:0];
        exitp.hard     = next_hard;
        exitp.zero     = next_zero;
        #0 tb_observe_hold(int'(rxctl.arm_pending));
      end
    end
    if (tb_finish(Z) != 0) $error("deframer test failed");
    $finish;
  end

endmodule
