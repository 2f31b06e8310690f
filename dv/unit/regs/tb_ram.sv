// ============================================================================
// tb_ram.sv : RAM wrapper testbench against a bench array
// ============================================================================

module tb_ram_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int SEED  = 1
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   reads
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              we_2p;
  logic              re_2p;
  logic [ADDR_W-1:0] waddr_2p;
  logic [ADDR_W-1:0] raddr_2p;
  logic [ WIDTH-1:0] wdata_2p;
  logic [ WIDTH-1:0] rdata_2p;
  logic              ce_1p;
  logic              we_1p;
  logic [ADDR_W-1:0] addr_1p;
  logic [ WIDTH-1:0] wdata_1p;
  logic [ WIDTH-1:0] rdata_1p;

  scw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram_1r1w (
      .clk  (clk),
      .we   (we_2p),
      .waddr(waddr_2p),
      .wdata(wdata_2p),
      .re   (re_2p),
      .raddr(raddr_2p),
      .rdata(rdata_2p)
  );

  scw_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram_1p (
      .clk  (clk),
      .ce   (ce_1p),
      .we   (we_1p),
      .addr (addr_1p),
      .wdata(wdata_1p),
      .rdata(rdata_1p)
  );

  // --------------------------------------------------------------------------
  // Bench arrays and expected words
  // --------------------------------------------------------------------------
  logic        [WIDTH-1:0] ref_2p    [DEPTH];
  logic        [WIDTH-1:0] ref_1p    [DEPTH];
  logic        [WIDTH-1:0] expect_2p;
  logic        [WIDTH-1:0] expect_1p;
  bit                      known_2p;
  bit                      known_1p;
  bit                      written_2p[DEPTH];
  bit                      written_1p[DEPTH];
  int unsigned             state;

  function automatic int unsigned next_rand();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 16) word = (word << 16) | WIDTH'(next_rand() >> 16);
    return word;
  endfunction

  initial begin
    state = SEED;
    errors = 0;
    reads = 0;
    known_2p = 0;
    known_1p = 0;
    we_2p = 0;
    re_2p = 0;
    ce_1p = 0;
    we_1p = 0;
    waddr_2p = '0;
    raddr_2p = '0;
    wdata_2p = '0;
    addr_1p = '0;
    wdata_1p = '0;
    for (int i = 0; i < DEPTH; i++) begin
      written_2p[i] = 0;
      written_1p[i] = 0;
    end
  end

  // Checks follow the wrapper rule: rdata holds the word of the last read.
  always @(negedge clk) begin
    if (known_2p && rdata_2p !== expect_2p) begin
      errors <= errors + 1;
      $display("FAIL 1r1w %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata_2p, expect_2p);
    end
    if (known_1p && rdata_1p !== expect_1p) begin
      errors <= errors + 1;
      $display("FAIL 1p %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata_1p, expect_1p);
    end
  end

  always @(posedge clk) begin
    logic [ADDR_W-1:0] waddr_next;

    if (re_2p && written_2p[raddr_2p]) begin
      expect_2p <= ref_2p[raddr_2p];
      known_2p  <= 1;
      reads     <= reads + 1;
    end else if (re_2p) begin
      known_2p <= 0;
    end
    if (we_2p) begin
      ref_2p[waddr_2p] <= wdata_2p;
      written_2p[waddr_2p] <= 1;
    end
    if (ce_1p && we_1p) begin
      ref_1p[addr_1p] <= wdata_1p;
      written_1p[addr_1p] <= 1;
    end else if (ce_1p && written_1p[addr_1p]) begin
      expect_1p <= ref_1p[addr_1p];
      known_1p  <= 1;
      reads     <= reads + 1;
    end else if (ce_1p) begin
      known_1p <= 0;
    end

    if (run) begin
      we_2p <= next_rand() % 2 == 0;
      re_2p <= next_rand() % 3 != 0;
      waddr_next = ADDR_W'(next_rand() % DEPTH);
      waddr_2p <= waddr_next;
      // One read in four hits the word written in the same cycle.
      raddr_2p <= (next_rand() % 4 == 0) ? waddr_next : ADDR_W'(next_rand() % DEPTH);
      wdata_2p <= rand_word();
      ce_1p    <= next_rand() % 4 != 0;
      we_1p    <= next_rand() % 2 == 0;
      addr_1p  <= ADDR_W'(next_rand() % DEPTH);
      wdata_1p <= rand_word();
    end else begin
      we_2p <= 0;
      re_2p <= 0;
      ce_1p <= 0;
    end
  end

endmodule

module tb_ram;

  logic clk;
  logic run;
  int   errors[6];
  int   reads [6];

  initial clk = 0;
  always #1 clk = ~clk;

  // Small flops, 1r1w tiles of each depth, 1p tiles of each kind
  tb_ram_case #(
      .DEPTH(16),
      .WIDTH(40),
      .SEED (11)
  ) u_case0 (
      .clk,
      .run,
      .errors(errors[0]),
      .reads (reads[0])
  );
  tb_ram_case #(
      .DEPTH(24),
      .WIDTH(300),
      .SEED (12)
  ) u_case1 (
      .clk,
      .run,
      .errors(errors[1]),
      .reads (reads[1])
  );
  tb_ram_case #(
      .DEPTH(80),
      .WIDTH(130),
      .SEED (13)
  ) u_case2 (
      .clk,
      .run,
      .errors(errors[2]),
      .reads (reads[2])
  );
  tb_ram_case #(
      .DEPTH(228),
      .WIDTH(100),
      .SEED (14)
  ) u_case3 (
      .clk,
      .run,
      .errors(errors[3]),
      .reads (reads[3])
  );
  tb_ram_case #(
      .DEPTH(160),
      .WIDTH(300),
      .SEED (15)
  ) u_case4 (
      .clk,
      .run,
      .errors(errors[4]),
      .reads (reads[4])
  );
  tb_ram_case #(
      .DEPTH(3000),
      .WIDTH(40),
      .SEED (16)
  ) u_case5 (
      .clk,
      .run,
      .errors(errors[5]),
      .reads (reads[5])
  );

  initial begin
    int passed;
    int failed;
    run = 0;
    passed = 0;
    failed = 0;
    repeat (4) @(posedge clk);
    run = 1;
    repeat (20000) @(posedge clk);
    run = 0;
    repeat (4) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      if (errors[i] == 0 && reads[i] > 1000) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL case %0d: %0d errors, %0d checked reads", i, errors[i], reads[i]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "RAM wrapper test failed");
    $finish;
  end

endmodule
