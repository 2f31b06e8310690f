// ============================================================================
// scw_rxalign_search.sv : alignment word search over every offset
// ============================================================================

module scw_rxalign_search
  import scw_pkg::*;
#(
    parameter int OFFSETS = WORD_BITS,
    parameter int ALIGN_OFFSET_W = $clog2(OFFSETS)
) (
    input  logic                      clk,
    input  logic [     2*OFFSETS-1:0] window,
    input  logic [ALIGN_OFFSET_W-1:0] check_offset,
    output logic                      hunt_hit,
    output logic [ALIGN_OFFSET_W-1:0] hunt_offset,
    output logic                      check_hit,
    output logic                      check_polarity
);

  localparam int CHUNK = 16;
  localparam int CHUNKS = AW_BITS / CHUNK;
  localparam int CHUNK_CNT_W = $clog2(CHUNK + 1);
  localparam int DIST_W = $clog2(AW_BITS + 1);
  localparam int GROUP = 32;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int GROUPS = (OFFSETS + GROUP - 1) / GROUP;
  localparam int GROUP_SEL_W = ALIGN_OFFSET_W - GROUP_W;
  localparam int GROUP_SELS = 2 ** GROUP_SEL_W;
  localparam logic [DIST_W-1:0] HIT0_MAX = DIST_W'(AW_HIT_MAX_DIST);
  localparam logic [DIST_W-1:0] HIT1_MIN = DIST_W'(AW_BITS - AW_HIT_MAX_DIST);

  function automatic logic [CHUNK_CNT_W-1:0] popcount(input logic [CHUNK-1:0] bits);
    logic [CHUNK_CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < CHUNK; i++) count += CHUNK_CNT_W'(bits[i]);
    return count;
  endfunction

  // Index of the lowest set bit, from a one-hot mask and OR trees
  function automatic logic [GROUP_W-1:0] lowest_index(input logic [GROUP-1:0] bits);
    logic [  GROUP-1:0] lowest;
    logic [GROUP_W-1:0] index;
    lowest = bits & (~bits + 1'b1);
    index  = '0;
    for (int i = 0; i < GROUP; i++) begin
      if (lowest[i]) index |= GROUP_W'(unsigned'(i));
    end
    return index;
  endfunction

  // --------------------------------------------------------------------------
  // Partial distances
  // --------------------------------------------------------------------------
  logic [CHUNK_CNT_W-1:0] chunk_count[OFFSETS][CHUNKS];

  always_ff @(posedge clk) begin
    for (int o = 0; o < OFFSETS; o++) begin
      for (int c = 0; c < CHUNKS; c++) begin
        chunk_count[o][c] <= popcount(window[o+c*CHUNK+:CHUNK] ^ ALIGN_WORD[c*CHUNK+:CHUNK]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Hit per offset and polarity
  // --------------------------------------------------------------------------
  logic [GROUPS*GROUP-1:0] hit0;
  logic [GROUPS*GROUP-1:0] hit1;

  always_ff @(posedge clk) begin
    hit0 <= '0;
    hit1 <= '0;
    for (int o = 0; o < OFFSETS; o++) begin
      logic [DIST_W-1:0] distance;
      distance = '0;
      for (int c = 0; c < CHUNKS; c++) distance += DIST_W'(chunk_count[o][c]);
      hit0[o] <= distance <= HIT0_MAX;
      hit1[o] <= distance >= HIT1_MIN;
    end
  end

  // --------------------------------------------------------------------------
  // Lowest hit per group, check bit per group
  // --------------------------------------------------------------------------
  logic [GROUPS-1:0] group_found;
  logic [GROUP_W-1:0] group_index[GROUPS];
  logic [GROUP_SELS-1:0] group_check0;
  logic [GROUP_SELS-1:0] group_check1;

  always_ff @(posedge clk) begin
    group_check0 <= '0;
    group_check1 <= '0;
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP-1:0] group_hit0;
      logic [GROUP-1:0] group_hit1;
      group_hit0 = hit0[g*GROUP+:GROUP];
      group_hit1 = hit1[g*GROUP+:GROUP];
      group_found[g]  <= |(group_hit0 | group_hit1);
      group_index[g]  <= lowest_index(group_hit0 | group_hit1);
      group_check0[g] <= group_hit0[check_offset[GROUP_W-1:0]];
      group_check1[g] <= group_hit1[check_offset[GROUP_W-1:0]];
    end
  end

  // --------------------------------------------------------------------------
  // Lowest group, check result
  // --------------------------------------------------------------------------
  logic [GROUP_SEL_W-1:0] check_group;

  assign check_group = check_offset[ALIGN_OFFSET_W-1:GROUP_W];

  always_ff @(posedge clk) begin
    logic [GROUPS-1:0] lowest;
    logic [GROUP_SEL_W-1:0] group;
    logic [GROUP_W-1:0] index;
    lowest = group_found & (~group_found + 1'b1);
    group  = '0;
    index  = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (lowest[g]) begin
        group |= GROUP_SEL_W'(unsigned'(g));
        index |= group_index[g];
      end
    end
    hunt_hit <= |group_found;
    hunt_offset <= {group, index};
    check_hit <= group_check0[check_group] | group_check1[check_group];
    check_polarity <= group_check1[check_group];
  end

endmodule
