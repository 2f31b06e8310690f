// ============================================================================
// tb_client_src.sv : rate-paced TX client source
// ============================================================================

module tb_client_src
  import scw_pkg::*;
  import tb_pkg::*;
(
    input  logic                           clk,
    input  longint unsigned                cycle,
    input  logic                           tready,
    output logic                           tvalid,
    output logic            [CLIENT_W-1:0] tdata
);

  // --------------------------------------------------------------------------
  // Settings, written by the test
  // --------------------------------------------------------------------------
  // Blocks arrive at rate_num / rate_den per cycle. A rate of zero keeps a
  // block offered in every cycle. In burst mode the source is on for
  // burst_on cycles and off for burst_off cycles.
  bit              enable = 0;
  int unsigned     rate_num = 0;
  int unsigned     rate_den = 1;
  int unsigned     burst_on = 0;
  int unsigned     burst_off = 0;
  int unsigned     backlog_max = 1 << 20;
  longint unsigned seed_state = 64'h9E37_79B9_7F4A_7C15;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  int unsigned     next_seq = 0;
  int unsigned     taken = 0;
  int unsigned     backlog = 0;
  int unsigned     backlog_peak = 0;
  int unsigned     held_cycles = 0;
  longint unsigned credit = 0;
  longint unsigned burst_phase = 0;
  longint unsigned take_cycle                           [$];
  block_t          pending;
  bit              have_pending = 0;

  block_scoreboard sb;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
  end

  // --------------------------------------------------------------------------
  // Arrivals and handshake
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    bit on;

    // Handshake of the cycle that just ended
    if (tvalid && tready) begin
      if (sb != null) sb.add_sent(tdata, cycle);
      take_cycle.push_back(cycle);
      taken++;
      have_pending = 0;
      if (backlog > 0) backlog--;
    end
    if (tvalid && !tready) held_cycles++;

    // Arrivals
    on = enable;
    if (enable && burst_on != 0) begin
      on = burst_phase < burst_on;
      burst_phase = (burst_phase + 1) % (burst_on + burst_off);
    end
    if (on) begin
      if (rate_num == 0) begin
        if (backlog == 0) backlog = 1;
      end else begin
        credit += rate_num;
        while (credit >= rate_den) begin
          credit -= rate_den;
          if (backlog < backlog_max) backlog++;
        end
      end
    end
    if (backlog > backlog_peak) backlog_peak = backlog;

    // Offer
    if (!have_pending && backlog > 0) begin
      pending = make_block(next_seq, seed_state);
      next_seq++;
      have_pending = 1;
    end
    tvalid <= have_pending;
    tdata  <= pending;
  end

endmodule
