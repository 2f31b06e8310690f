// ============================================================================
// proc_lint_top.sv : flat-port shell for linting one processor
// ============================================================================

module proc_lint_top
  import scw_pkg::*;
#(
    parameter int PROC_INDEX = 0
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        scan_en,
    input  logic                        gate_open,
    input  profile_t     [         1:0] prof,
    input  logic                        rd_valid,
    input  logic         [ PHASE_W-1:0] rd_phase,
    input  post_word_t   [NUM_MATS-1:0] rd_post,
    input  rb_desc_t                    rd_desc,
    input  rb_rows_t                    prev_rows,
    input  phase_signs_t                prev_signs,
    output logic                        wb_valid,
    output logic         [ PHASE_W-1:0] wb_phase,
    output delta_word_t  [NUM_MATS-1:0] wb_delta,
    output logic                        sat,
    output rb_rows_t                    next_rows,
    output phase_signs_t                next_signs
);

  scw_cfg_if cfg ();
  scw_proc_if port ();
  scw_link_if prev ();
  scw_link_if next ();

  // Settings
  assign cfg.prof          = prof;
  assign cfg.slot_valid    = '0;
  assign cfg.iters         = '0;
  assign cfg.offset        = '0;
  assign cfg.tx_en         = 1'b0;
  assign cfg.rx_en         = 1'b0;
  assign cfg.tx_start_slot = 1'b0;
  assign cfg.tx_rst        = 1'b0;
  assign cfg.rx_rst        = 1'b0;
  assign cfg.gate_open     = gate_open;

  // Processor port
  assign port.rd_valid     = rd_valid;
  assign port.rd_phase     = rd_phase;
  assign port.rd_post      = rd_post;
  assign port.rd_desc      = rd_desc;
  assign wb_valid          = port.wb_valid;
  assign wb_phase          = port.wb_phase;
  assign wb_delta          = port.wb_delta;
  assign sat               = port.sat;

  // Links
  assign prev.rows         = prev_rows;
  assign prev.signs        = prev_signs;
  assign next_rows         = next.rows;
  assign next_signs        = next.signs;

  scw_proc #(
      .PROC_INDEX(PROC_INDEX)
  ) u_proc (
      .clk    (clk),
      .rst    (rst),
      .scan_en(scan_en),
      .cfg    (cfg.unit),
      .port   (port.proc),
      .prev   (prev.dst),
      .next   (next.src)
  );

endmodule
