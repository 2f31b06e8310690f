// ============================================================================
// tb_wmem_pkg.sv : hash functions shared by the window testbench
// ============================================================================

package tb_wmem_pkg;
  import scw_pkg::*;

  localparam int unsigned SEED = 32'h5C17_0001;

  function automatic int unsigned mix(int a, int b, int c, int d);
    int unsigned x;
    x = int'(a) * 32'h9E37_79B1 ^ int'(b) * 32'h85EB_CA77 ^ int'(c) * 32'hC2B2_AE3D ^
        int'(d) * 32'h27D4_EB2F ^ SEED;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A_2D39;
    x = x ^ (x >> 15);
    return x;
  endfunction

  // Write-back delta of processor i for row block r, mostly small
  function automatic int delta_value(int i, int r, int m, int k, int b);
    int unsigned x;
    x = mix(i + 1, r + 1000, m * 8 + k, b);
    if (x % 100 < 4) return int'((x >> 8) % 161) - 80;
    return int'((x >> 8) % 13) - 6;
  endfunction

  function automatic logic sat_value(int i, int r);
    return (mix(i + 77, r + 5000, 3, 4) % 3) == 0;
  endfunction

  // Channel LLR of bit b of the word delivered in a cycle
  function automatic int llr_value(int cycle, int b);
    return int'(mix(cycle, b, 55, 66) % 63) - 31;
  endfunction

endpackage
