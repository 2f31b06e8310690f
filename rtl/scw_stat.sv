// ============================================================================
// scw_stat.sv : FEC and alignment counters with snapshot
// ============================================================================

module scw_stat
  import scw_pkg::*;
  import scw_regmap_pkg::*;
#(
    parameter bit HISTOGRAM = 1'b1
) (
    input logic              clk,
    input logic              rst,
          scw_event_if.stat  ev,
          scw_statrd_if.stat snap
);

  logic take;
  logic clear;

  assign take  = snap.take;
  assign clear = snap.take && snap.clear;

  // --------------------------------------------------------------------------
  // Bit counters
  // --------------------------------------------------------------------------
  logic [WIDE_CNT_W-1:0] corr_snapshot;
  logic [WIDE_CNT_W-1:0] dec_snapshot;

  scw_stat_counter #(
      .WIDTH(WIDE_CNT_W),
      .INC_W(BITCNT_W)
  ) u_corr (
      .clk     (clk),
      .rst     (rst),
      .inc     (ev.exit_valid ? ev.corr_bits : '0),
      .take    (take),
      .clear   (clear),
      .snapshot(corr_snapshot)
  );

  scw_stat_counter #(
      .WIDTH(WIDE_CNT_W),
      .INC_W(BITCNT_W)
  ) u_dec (
      .clk     (clk),
      .rst     (rst),
      .inc     (ev.exit_valid ? ev.dec_bits : '0),
      .take    (take),
      .clear   (clear),
      .snapshot(dec_snapshot)
  );

  assign snap.cnt[CNT_CORR_LO] = corr_snapshot[DATA_W-1:0];
  assign snap.cnt[CNT_CORR_HI] = DATA_W'(corr_snapshot[WIDE_CNT_W-1:DATA_W]);
  assign snap.cnt[CNT_DEC_LO]  = dec_snapshot[DATA_W-1:0];
  assign snap.cnt[CNT_DEC_HI]  = DATA_W'(dec_snapshot[WIDE_CNT_W-1:DATA_W]);

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------
  localparam int FIRST_EVENT = CNT_UNCORR_POS;
  localparam int NUM_EVENTS = CNT_TX_BLOCKS - FIRST_EVENT + 1;

  logic [NUM_EVENTS-1:0] events;

  always_comb begin
    events                                    = '0;
    events[int'(CNT_UNCORR_POS)-FIRST_EVENT]  = ev.uncorr_pos;
    events[int'(CNT_LOCK_GAIN)-FIRST_EVENT]   = ev.lock_gain;
    events[int'(CNT_LOCK_LOSS)-FIRST_EVENT]   = ev.lock_loss;
    events[int'(CNT_AW_MISS)-FIRST_EVENT]     = ev.aw_miss;
    events[int'(CNT_GAP_WORDS)-FIRST_EVENT]   = ev.gap_word;
    events[int'(CNT_RX_SWITCHES)-FIRST_EVENT] = ev.rx_switch;
    events[int'(CNT_UNANNOUNCED)-FIRST_EVENT] = ev.unannounced;
    events[int'(CNT_RX_BLOCKS)-FIRST_EVENT]   = ev.rx_block;
    events[int'(CNT_RX_MARKED)-FIRST_EVENT]   = ev.rx_marked;
    events[int'(CNT_TX_BLOCKS)-FIRST_EVENT]   = ev.tx_block;
  end

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_event
    scw_stat_counter #(
        .WIDTH(CNT_W),
        .INC_W(1)
    ) u_count (
        .clk     (clk),
        .rst     (rst),
        .inc     (events[e]),
        .take    (take),
        .clear   (clear),
        .snapshot(snap.cnt[FIRST_EVENT+e])
    );
  end

  // --------------------------------------------------------------------------
  // Row-block updates
  // --------------------------------------------------------------------------
  scw_stat_counter #(
      .WIDTH(CNT_W),
      .INC_W(UPD_W)
  ) u_updates (
      .clk     (clk),
      .rst     (rst),
      .inc     (ev.hist_valid ? ev.updates : '0),
      .take    (take),
      .clear   (clear),
      .snapshot(snap.cnt[CNT_UPDATES])
  );

  // --------------------------------------------------------------------------
  // Histogram
  // --------------------------------------------------------------------------
  if (HISTOGRAM) begin : g_hist
    scw_stat_hist u_hist (
        .clk       (clk),
        .rst       (rst),
        .hist_valid(ev.hist_valid),
        .hist_bin  (ev.hist_bin),
        .take      (take),
        .clear     (clear),
        .snapshot  (snap.hist)
    );
  end else begin : g_no_hist
    // The histogram bin has no sink in this build.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_hist;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_hist = ^ev.hist_bin;
    assign snap.hist   = '0;
  end

endmodule
