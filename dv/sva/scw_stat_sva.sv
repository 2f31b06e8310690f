// ============================================================================
// scw_stat_sva.sv : counter saturation and snapshot checks
// ============================================================================

module scw_stat_sva #(
    parameter int WIDTH = 32,
    parameter int INC_W = 1
) (
    input logic             clk,
    input logic             rst,
    input logic [INC_W-1:0] inc,
    input logic             take,
    input logic             clear,
    input logic [WIDTH-1:0] count,
    input logic [WIDTH-1:0] snapshot
);

  localparam logic [WIDTH-1:0] FULL = '1;

  // --------------------------------------------------------------------------
  // Saturation
  // --------------------------------------------------------------------------
  full_stays_full :
  assert property (@(posedge clk) disable iff (rst) count == FULL && !(take && clear) |=> count == FULL);

  never_wraps :
  assert property (@(posedge clk) disable iff (rst) !(take && clear) |=> count >= $past(count));

  // A multi-bit increment is added whole or limited at full scale
  adds_increment :
  assert property (@(posedge clk) disable iff (rst) !(take && clear)
                   |=> count == (($past(count) > FULL - WIDTH'($past(inc)))
                                 ? FULL : $past(count) + WIDTH'($past(inc))));

  // --------------------------------------------------------------------------
  // Snapshot
  // --------------------------------------------------------------------------
  snapshot_copies_live :
  assert property (@(posedge clk) disable iff (rst) take |=> snapshot == $past(count));

  snapshot_holds :
  assert property (@(posedge clk) disable iff (rst) !take |=> snapshot == $past(snapshot));

  clear_keeps_event :
  assert property (@(posedge clk) disable iff (rst) take && clear |=> count == WIDTH'($past(inc)));

endmodule

bind scw_stat_counter scw_stat_sva #(
    .WIDTH(WIDTH),
    .INC_W(INC_W)
) u_stat_sva (
    .clk     (clk),
    .rst     (rst),
    .inc     (inc),
    .take    (take),
    .clear   (clear),
    .count   (count),
    .snapshot(snapshot)
);
