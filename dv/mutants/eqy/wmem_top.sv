// ============================================================================
// wmem_top.sv : window memory with its interfaces as plain ports
// ============================================================================

module wmem_top
  import scw_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst,

    // Entry
    input  logic        [      PHASE_W-1:0]   entry_phase_lead,
    input  logic                              entry_flush,
    input  post_word_t                        entry_word,
    input  logic        [    WORD_BITS-1:0]   entry_chan_sign,
    input  pos_tag_t                          entry_tag,
    input  rb_desc_t                          entry_desc,
    output logic        [              1:0]   entry_busy,

    // Processor ports
    output logic                              rd_valid[N_PROC],
    output logic        [      PHASE_W-1:0]   rd_phase[N_PROC],
    output post_word_t  [     NUM_MATS-1:0]   rd_post [N_PROC],
    output rb_desc_t                          rd_desc [N_PROC],
    input  logic                              wb_valid[N_PROC],
    input  logic        [      PHASE_W-1:0]   wb_phase[N_PROC],
    input  delta_word_t [     NUM_MATS-1:0]   wb_delta[N_PROC],
    input  logic                              sat     [N_PROC],

    // Exit
    output logic                              exit_valid,
    output logic        [      PHASE_W-1:0]   exit_phase,
    output pos_tag_t                          exit_tag,
    output rb_desc_t                          exit_desc,
    output logic        [       HIST_W-1:0]   exit_hist_bin,
    output logic        [        UPD_W-1:0]   exit_updates,
    output logic        [    WORD_BITS-1:0]   exit_hard,
    output logic        [    WORD_BITS-1:0]   exit_zero,
    output logic        [    WORD_BITS-1:0]   exit_chan_sign,

    // Exit events
    output logic                              ev_exit_valid,
    output logic        [     BITCNT_W-1:0]   ev_corr_bits,
    output logic        [     BITCNT_W-1:0]   ev_dec_bits,
    output logic                              ev_hist_valid,
    output logic        [       HIST_W-1:0]   ev_hist_bin,
    output logic        [        UPD_W-1:0]   ev_updates
);

  scw_entry_if entry ();
  scw_exit_if  exitp ();
  scw_event_if ev ();

  // Entry side
  assign entry.phase_lead = entry_phase_lead;
  assign entry.flush      = entry_flush;
  assign entry.word       = entry_word;
  assign entry.chan_sign  = entry_chan_sign;
  assign entry.tag        = entry_tag;
  assign entry.desc       = entry_desc;
  assign entry_busy       = entry.busy;

  // Exit side
  assign exit_valid     = exitp.valid;
  assign exit_phase     = exitp.phase;
  assign exit_tag       = exitp.tag;
  assign exit_desc      = exitp.desc;
  assign exit_hist_bin  = exitp.hist_bin;
  assign exit_updates   = exitp.updates;
  assign exit_hard      = exitp.hard;
  assign exit_zero      = exitp.zero;
  assign exit_chan_sign = exitp.chan_sign;

  assign ev_exit_valid = ev.exit_valid;
  assign ev_corr_bits  = ev.corr_bits;
  assign ev_dec_bits   = ev.dec_bits;
  assign ev_hist_valid = ev.hist_valid;
  assign ev_hist_bin   = ev.hist_bin;
  assign ev_updates    = ev.updates;

  scw_wmem u_wmem (
      .clk     (clk),
      .rst     (rst),
      .entry   (entry.mem),
      .rd_valid(rd_valid),
      .rd_phase(rd_phase),
      .rd_post (rd_post),
      .rd_desc (rd_desc),
      .wb_valid(wb_valid),
      .wb_phase(wb_phase),
      .wb_delta(wb_delta),
      .sat     (sat),
      .exitp   (exitp.mem),
      .ev_exit (ev.exitp)
  );

endmodule
