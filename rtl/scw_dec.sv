// ============================================================================
// scw_dec.sv : window decoder with its check processors
// ============================================================================

module scw_dec
  import scw_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic scan_en,

    scw_cfg_if.unit    cfg,
    scw_rxword_if.dst  rx,
    scw_arm_if.wctl    arm,
    scw_exit_if.mem    exitp,
    scw_rxctl_if.wctl  rxctl,
    scw_event_if.exitp ev_exit,
    scw_event_if.wctl  ev_wctl
);

  scw_entry_if entry ();
  scw_proc_if proc_if[N_PROC] ();
  scw_link_if link[N_PROC+1] ();

  // ==========================================================================
  // Window control
  // ==========================================================================
  scw_wctl u_wctl (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg),
      .rx   (rx),
      .arm  (arm),
      .rxctl(rxctl),
      .ev   (ev_wctl),
      .entry(entry)
  );

  // ==========================================================================
  // Window memory
  // ==========================================================================
  logic                       rd_valid[N_PROC];
  logic        [ PHASE_W-1:0] rd_phase[N_PROC];
  post_word_t  [NUM_MATS-1:0] rd_post [N_PROC];
  rb_desc_t                   rd_desc [N_PROC];
  logic                       wb_valid[N_PROC];
  logic        [ PHASE_W-1:0] wb_phase[N_PROC];
  delta_word_t [NUM_MATS-1:0] wb_delta[N_PROC];
  logic                       sat     [N_PROC];

  scw_wmem u_wmem (
      .clk     (clk),
      .rst     (rst),
      .entry   (entry),
      .rd_valid(rd_valid),
      .rd_phase(rd_phase),
      .rd_post (rd_post),
      .rd_desc (rd_desc),
      .wb_valid(wb_valid),
      .wb_phase(wb_phase),
      .wb_delta(wb_delta),
      .sat     (sat),
      .exitp   (exitp),
      .ev_exit (ev_exit)
  );

  // ==========================================================================
  // Check processors
  // ==========================================================================
  // Processor 0 starts from the zero state and never reads its link.
  assign link[0].signs = '0;
  assign link[0].rows  = {Z{ZERO_CHECK_ROWS}};

  for (genvar i = 0; i < N_PROC; i++) begin : g_proc
    assign proc_if[i].rd_valid = rd_valid[i];
    assign proc_if[i].rd_phase = rd_phase[i];
    assign proc_if[i].rd_post  = rd_post[i];
    assign proc_if[i].rd_desc  = rd_desc[i];
    assign wb_valid[i]         = proc_if[i].wb_valid;
    assign wb_phase[i]         = proc_if[i].wb_phase;
    assign wb_delta[i]         = proc_if[i].wb_delta;
    assign sat[i]              = proc_if[i].sat;

    scw_proc #(
        .PROC_INDEX(i)
    ) u_proc (
        .clk    (clk),
        .rst    (rst),
        .scan_en(scan_en),
        .cfg    (cfg),
        .port   (proc_if[i]),
        .prev   (link[i]),
        .next   (link[i+1])
    );
  end

endmodule
