// ============================================================================
// tb_rxalign.sv : aligner testbench top
// ============================================================================

module tb_rxalign;
  import scw_pkg::*;

  localparam int LLR_BITS = WORD_BITS * LLR_W;

  import "DPI-C" function int tb_drive(
    output bit rst,
    output bit rx_en,
    output bit rx_valid,
    output bit [LLR_BITS-1:0] llr
  );

  import "DPI-C" function void tb_observe(
    input bit valid,
    input bit [LLR_BITS-1:0] llr,
    input int word_idx,
    input bit aw_hit,
    input bit aw_polarity,
    input bit lock_start,
    input bit lock,
    input bit lock_gain,
    input bit lock_loss,
    input bit error_lock_loss,
    input bit aw_miss,
    input bit gap_word
  );

  import "DPI-C" function int tb_finish(input int z);

  import "DPI-C" function void tb_set_align_word(input longint align_word);

  logic                clk;
  logic                rst = 1'b1;
  logic [LLR_BITS-1:0] rx_llr = '0;
  logic                rx_valid = 1'b0;
  logic                rx_en = 1'b0;

  scw_cfg_if cfg ();
  scw_rxword_if out ();
  scw_rxctl_if rxctl ();
  scw_event_if ev ();

  assign cfg.rx_en = rx_en;

  scw_rxalign u_dut (
      .clk     (clk),
      .rst     (rst),
      .cfg     (cfg),
      .rx_llr  (rx_llr),
      .rx_valid(rx_valid),
      .out     (out),
      .rxctl   (rxctl),
      .ev      (ev)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Stimulus and checks, once per cycle between edges
  // --------------------------------------------------------------------------
  initial begin
    bit                done;
    bit                next_rst;
    bit                next_en;
    bit                next_valid;
    bit [LLR_BITS-1:0] next_llr;
    done = 1'b0;
    tb_set_align_word(longint'(ALIGN_WORD));
    while (!done) begin
      @(negedge clk);
      tb_observe(out.valid, out.llr, int'(out.word_idx), out.aw_hit, out.aw_polarity,
                 out.lock_start, rxctl.lock, ev.lock_gain, ev.lock_loss, rxctl.lock_loss,
                 ev.aw_miss, ev.gap_word);
      if (tb_drive(next_rst, next_en, next_valid, next_llr) == 0) begin
        done = 1'b1;
      end else begin
        rst      = next_rst;
        rx_en    = next_en;
        rx_valid = next_valid;
        rx_llr   = next_llr;
      end
    end
    if (tb_finish(Z) != 0) $error("aligner test failed");
    $finish;
  end

endmodule
