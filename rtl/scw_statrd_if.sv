// ============================================================================
// scw_statrd_if.sv : counter snapshot between statistics and registers
// ============================================================================

interface scw_statrd_if;
  import scw_pkg::*;
  import scw_regmap_pkg::*;

  logic                                 take;
  logic                                 clear;
  logic [NUM_CNT_WORDS-1:0][DATA_W-1:0] cnt;
  logic [    HIST_BINS-1:0][DATA_W-1:0] hist;

  modport regs(output take, output clear, input cnt, input hist);

  modport stat(input take, input clear, output cnt, output hist);
endinterface
