// ============================================================================
// tb_stat.sv : statistics testbench top
// ============================================================================

module tb_stat;
  import scw_pkg::*;
  import scw_regmap_pkg::*;

`ifdef TB_NO_HIST
  localparam bit HISTOGRAM = 1'b0;
`else
  localparam bit HISTOGRAM = 1'b1;
`endif
  localparam int EVENTS = 10;
  localparam int PRELOAD_CYCLE = 3000;
  localparam logic [CNT_W-1:0] NEAR_FULL = CNT_W'(32'hFFFF_FF00);
  localparam logic [WIDE_CNT_W-1:0] WIDE_NEAR_FULL = WIDE_CNT_W'(48'hFFFF_FFFF_8000);

  import "DPI-C" function int tb_drive(
    input  int cycle,
    output bit rst,
    output int events,
    output bit exit_valid,
    output int corr_bits,
    output int dec_bits,
    output bit hist_valid,
    output int hist_bin,
    output int updates,
    output bit take,
    output bit clear
  );

  import "DPI-C" function void tb_preload(
    input longint value,
    input longint wide_value
  );

  import "DPI-C" function void tb_observe(
    input int word,
    input int value
  );

  import "DPI-C" function void tb_observe_hist(
    input int bin,
    input int value
  );

  import "DPI-C" function void tb_cycle_done();

  import "DPI-C" function int tb_finish();

  logic clk;
  logic rst;
  logic preload;

  scw_event_if ev ();
  scw_statrd_if snap ();

  scw_stat #(
      .HISTOGRAM(HISTOGRAM)
  ) u_dut (
      .clk (clk),
      .rst (rst),
      .ev  (ev),
      .snap(snap)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Counters forced near saturation for one edge
  // --------------------------------------------------------------------------
  for (genvar e = 0; e < EVENTS; e++) begin : g_force_event
    always @(negedge clk) begin
      if (preload) force u_dut.g_event[e].u_count.count = NEAR_FULL;
      else release u_dut.g_event[e].u_count.count;
    end
  end

  if (HISTOGRAM) begin : g_force_hist
    for (genvar b = 0; b < HIST_BINS; b++) begin : g_force_bin
      always @(negedge clk) begin
        if (preload) force u_dut.g_hist.u_hist.g_bin[b].u_bin.count = NEAR_FULL;
        else release u_dut.g_hist.u_hist.g_bin[b].u_bin.count;
      end
    end
  end

  always @(negedge clk) begin
    if (preload) begin
      force u_dut.u_corr.count = WIDE_NEAR_FULL;
      force u_dut.u_dec.count = WIDE_NEAR_FULL;
      force u_dut.u_updates.count = NEAR_FULL;
    end else begin
      release u_dut.u_corr.count;
      release u_dut.u_dec.count;
      release u_dut.u_updates.count;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------
  initial begin
    int cycle;
    bit next_rst;
    int events;
    bit exit_valid;
    int corr_bits;
    int dec_bits;
    bit hist_valid;
    int hist_bin;
    int updates;
    bit take;
    bit clear;
    rst     = 1'b1;
    preload = 1'b0;
    cycle   = 0;
    forever begin
      @(negedge clk);
      for (int w = 0; w < NUM_CNT_WORDS; w++) tb_observe(w, int'(snap.cnt[w]));
      for (int b = 0; b < HIST_BINS; b++) tb_observe_hist(b, int'(snap.hist[b]));
      tb_cycle_done();
      preload = cycle == PRELOAD_CYCLE;
      if (preload) tb_preload(longint'(NEAR_FULL), longint'(WIDE_NEAR_FULL));

      // A forced count is no increment, so the step check rests over the
      // two edges that see the force.
      if (preload) $assertoff(0, u_dut);
      if (cycle == PRELOAD_CYCLE + 2) $asserton(0, u_dut);
      if (tb_drive(
              cycle,
              next_rst,
              events,
              exit_valid,
              corr_bits,
              dec_bits,
              hist_valid,
              hist_bin,
              updates,
              take,
              clear
          ) == 0) begin
        break;
      end
      rst            = next_rst;
      ev.uncorr_pos  = events[0];
      ev.lock_gain   = events[1];
      ev.lock_loss   = events[2];
      ev.aw_miss     = events[3];
      ev.gap_word    = events[4];
      ev.rx_switch   = events[5];
      ev.unannounced = events[6];
      ev.rx_block    = events[7];
      ev.rx_marked   = events[8];
      ev.tx_block    = events[9];
      ev.exit_valid  = exit_valid;
      ev.corr_bits   = BITCNT_W'(corr_bits);
      ev.dec_bits    = BITCNT_W'(dec_bits);
      ev.hist_valid  = hist_valid;
      ev.hist_bin    = HIST_W'(hist_bin);
      ev.updates     = UPD_W'(updates);
      snap.take      = take;
      snap.clear     = clear;
      cycle++;
    end
    if (tb_finish() != 0) $error("statistics test failed");
    $finish;
  end

endmodule
