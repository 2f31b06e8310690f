// ============================================================================
// scw_txfrm.sv : transmit framer and line stage
// ============================================================================

module scw_txfrm
  import scw_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,
           scw_cfg_if.unit                   cfg,
           scw_axis_if.dst                   s_axis,
           scw_txctl_if.tx                   ctl,
           scw_txword_if.src                 to_enc,
           scw_txword_if.dst                 from_enc,
    output logic             [WORD_BITS-1:0] tx_data,
    output logic                             tx_valid,
           scw_event_if.tx                   ev
);

  // --------------------------------------------------------------------------
  // Frame-start lead
  // --------------------------------------------------------------------------
  // Frame start to word 0 on tx_data: the gearbox starts word 0 two cycles
  // after the frame start and takes three stages, the encoder adds its fixed
  // latency, and the line stage takes LINE_DELAY + 3 cycles.
  localparam int GEAR_LEAD = 2;
  localparam int GEAR_STAGES = 3;
  localparam int ENC_LATENCY = 9;
  localparam int LINE_DELAY = TX_MAP_LEAD - GEAR_LEAD - GEAR_STAGES - ENC_LATENCY - 3;

  logic path_rst;

  // A disabled path is held like a reset, so it restarts on a new chain.
  assign path_rst = rst || !cfg.tx_en;

  // --------------------------------------------------------------------------
  // Client FIFO
  // --------------------------------------------------------------------------
  logic                accept;
  logic                pop;
  logic [CLIENT_W-1:0] head;
  logic [CLIENT_W-1:0] next;

  // Queue and FIFO fill, gearbox needs and the first-word marker are read by
  // the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         2:0] queued;
  logic [         6:0] stored;
  logic                need_head;
  logic                need_next;
  logic                tx_first;
  /* verilator lint_on UNUSEDSIGNAL */

  scw_txfrm_fifo u_fifo (
      .clk   (clk),
      .rst   (path_rst),
      .s_axis(s_axis),
      .accept(accept),
      .pop   (pop),
      .head  (head),
      .next  (next),
      .queued(queued),
      .stored(stored)
  );

  assign ev.tx_block = accept;

  // --------------------------------------------------------------------------
  // Frame builder
  // --------------------------------------------------------------------------
  logic                   frame_start;
  logic                   desc_slot;
  logic                   desc_short;
  logic                   desc_last;
  logic [      MEM_W-1:0] desc_memory;
  logic                   desc_chain_start;
  logic                   desc_ann_valid;
  logic                   desc_ann_slot;
  logic [ OH_COUNT_W-1:0] desc_countdown;
  logic [BLOCK_IDX_W-1:0] desc_blocks;

  scw_txfrm_build u_build (
      .clk             (clk),
      .rst             (path_rst),
      .cfg             (cfg),
      .ctl             (ctl),
      .accept          (accept),
      .frame_start     (frame_start),
      .desc_slot       (desc_slot),
      .desc_short      (desc_short),
      .desc_last       (desc_last),
      .desc_memory     (desc_memory),
      .desc_chain_start(desc_chain_start),
      .desc_ann_valid  (desc_ann_valid),
      .desc_ann_slot   (desc_ann_slot),
      .desc_countdown  (desc_countdown),
      .desc_blocks     (desc_blocks)
  );

  // --------------------------------------------------------------------------
  // Gearbox
  // --------------------------------------------------------------------------
  scw_txfrm_gear u_gear (
      .clk             (clk),
      .rst             (path_rst),
      .frame_start     (frame_start),
      .desc_slot       (desc_slot),
      .desc_short      (desc_short),
      .desc_last       (desc_last),
      .desc_memory     (desc_memory),
      .desc_chain_start(desc_chain_start),
      .desc_ann_valid  (desc_ann_valid),
      .desc_ann_slot   (desc_ann_slot),
      .desc_countdown  (desc_countdown),
      .desc_blocks     (desc_blocks),
      .head            (head),
      .next            (next),
      .pop             (pop),
      .need_head       (need_head),
      .need_next       (need_next),
      .to_enc          (to_enc)
  );

  // --------------------------------------------------------------------------
  // Line stage
  // --------------------------------------------------------------------------
  scw_txfrm_line #(
      .LINE_DELAY(LINE_DELAY)
  ) u_line (
      .clk     (clk),
      .rst     (path_rst),
      .from_enc(from_enc),
      .tx_data (tx_data),
      .tx_valid(tx_valid),
      .tx_first(tx_first)
  );

endmodule
