// ============================================================================
// tb_proc.sv : processor testbench against the reference row-block update
// ============================================================================

module tb_proc;
  import scw_pkg::*;

`ifndef TB_SLOTS
  `define TB_SLOTS 200
`endif

  localparam int NUM_SLOTS = `TB_SLOTS;
  localparam int SECOND_PROC = 5;
  localparam int DUTS = 2;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;
  localparam int OUT_START = 2 * NUM_PHASES;
  localparam int LINK_START = 3 * NUM_PHASES;
  localparam int RUN_CYCLES = NUM_PHASES * NUM_SLOTS + LINK_START + NUM_PHASES + 1;
  localparam int MAX_REPORTS = 10;

  // One slot is left unread, and a reset pulse in its middle flushes the
  // updates still in flight.
  localparam int RESET_SLOT = NUM_SLOTS / 2;
  localparam int RESET_START = NUM_PHASES * RESET_SLOT + 2;
  localparam int RESET_END = RESET_START + 3;

  // --------------------------------------------------------------------------
  // Reference glue
  // --------------------------------------------------------------------------
  import "DPI-C" function int glue_init(
    input int seed,
    input int z,
    input int second_proc,
    input int mode
  );
  import "DPI-C" function int glue_prof_rows(input int slot);
  import "DPI-C" function int glue_prof_memory(input int slot);
  import "DPI-C" function int glue_prof_edges(input int slot);
  import "DPI-C" function int glue_lane(
    input int slot,
    input int group,
    input int lane,
    input int field
  );
  import "DPI-C" function void glue_make_slot(input int u);
  import "DPI-C" function int glue_summary();
  import "DPI-C" function int glue_desc(
    input int u,
    input int field
  );
  import "DPI-C" function int glue_post(
    input int u,
    input int m,
    input int col,
    input int bit_idx
  );
  import "DPI-C" function int glue_st_in(
    input int u,
    input int z,
    input int field,
    input int index
  );
  import "DPI-C" function int glue_exp_update(
    input int u,
    input int dut
  );
  import "DPI-C" function int glue_exp_sat(
    input int u,
    input int dut
  );
  import "DPI-C" function int glue_exp_delta(
    input int u,
    input int dut,
    input int m,
    input int col,
    input int bit_idx
  );
  import "DPI-C" function int glue_exp_st(
    input int u,
    input int dut,
    input int z,
    input int field,
    input int index
  );

  // --------------------------------------------------------------------------
  // Clock, reset and units
  // --------------------------------------------------------------------------
  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  scw_cfg_if cfg ();
  scw_proc_if port_first ();
  scw_proc_if port_second ();
  scw_link_if prev_link ();
  scw_link_if next_first ();
  scw_link_if next_second ();

  // Both processors read the same link; processor 0 must ignore it.
  scw_proc #(
      .PROC_INDEX(0)
  ) u_first (
      .clk (clk),
      .rst (rst),
      .cfg (cfg.unit),
      .port(port_first.proc),
      .prev(prev_link.dst),
      .next(next_first.src)
  );

  scw_proc #(
      .PROC_INDEX(SECOND_PROC)
  ) u_second (
      .clk (clk),
      .rst (rst),
      .cfg (cfg.unit),
      .port(port_second.proc),
      .prev(prev_link.dst),
      .next(next_second.src)
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int seed;
  int mode;
  int passed;
  int failed;
  int reports;
  int nonzero_deltas;
  int updates;
  int passthroughs;
  int satisfied;

  function automatic void report(input string text);
    if (reports < MAX_REPORTS) $display("FAIL %s", text);
    reports++;
  endfunction

  function automatic logic slot_read(input int u);
    return u != RESET_SLOT;
  endfunction

  // Reset is asserted in some cycle from first to first + length
  function automatic logic flushed(input int first, input int length);
    return first < RESET_END && first + length >= RESET_START;
  endfunction

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  task automatic load_profiles();
    for (int s = 0; s < 2; s++) begin
      cfg.prof[s].memory    = MEM_W'(glue_prof_memory(s));
      cfg.prof[s].rows      = 3'(glue_prof_rows(s));
      cfg.prof[s].num_edges = EDGE_W'(glue_prof_edges(s));
      for (int k = 0; k < NUM_PHASES; k++) begin
        for (int l = 0; l < LANES; l++) begin
          cfg.prof[s].lanes[k][l].valid = glue_lane(s, k, l, 0) != 0;
          cfg.prof[s].lanes[k][l].mat   = MAT_W'(glue_lane(s, k, l, 1));
          cfg.prof[s].lanes[k][l].row   = ROW_W'(glue_lane(s, k, l, 2));
          cfg.prof[s].lanes[k][l].shift = SHIFT_W'(glue_lane(s, k, l, 3));
        end
      end
    end
    cfg.slot_valid    = 2'b11;
    cfg.iters         = ITER_W'(N_PROC);
    cfg.offset        = OFFSET_W'(1);
    cfg.tx_en         = 1'b0;
    cfg.rx_en         = 1'b1;
    cfg.tx_start_slot = 1'b0;
    cfg.tx_rst        = 1'b0;
    cfg.rx_rst        = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus of one cycle
  // --------------------------------------------------------------------------
  rb_desc_t desc_now;
  post_word_t [NUM_MATS-1:0] post_now;
  rb_rows_t rows_now;
  phase_signs_t signs_now;

  task automatic drive(input int n);
    int u;
    int k;
    u = n / NUM_PHASES;
    k = n % NUM_PHASES;
    if (k == 0 && n >= 0 && u < NUM_SLOTS) glue_make_slot(u);

    // Rows of slot u stand from the cycle after its read of phase 0
    if (k == 1 && u < NUM_SLOTS && slot_read(u)) prev_link.rows <= rows_now;

    if (n < 0 || u >= NUM_SLOTS || !slot_read(u)) begin
      port_first.rd_valid  <= 1'b0;
      port_first.rd_phase  <= '0;
      port_second.rd_valid <= 1'b0;
      port_second.rd_phase <= '0;
      return;
    end

    if (k == 0) begin
      desc_now.valid   = glue_desc(u, 0) != 0;
      desc_now.slot    = glue_desc(u, 1) != 0;
      desc_now.skip    = glue_desc(u, 2) != 0;
      desc_now.mask_b1 = glue_desc(u, 3) != 0;
      desc_now.mask_b2 = glue_desc(u, 4) != 0;
      desc_now.mask_b3 = glue_desc(u, 7) != 0;
      desc_now.iters   = ITER_W'(glue_desc(u, 5));
      desc_now.offset  = OFFSET_W'(glue_desc(u, 6));
      for (int z = 0; z < Z; z++) begin
        for (int j = 0; j < MAX_ROWS; j++) begin
          rows_now[z].rows[j].min1 = MAG_W'(glue_st_in(u, z, 0, j));
          rows_now[z].rows[j].min2 = MAG_W'(glue_st_in(u, z, 1, j));
          rows_now[z].rows[j].idx  = PLACE_W'(glue_st_in(u, z, 2, j));
          rows_now[z].parity[j]    = glue_st_in(u, z, 3, j) != 0;
        end
      end
    end

    for (int z = 0; z < Z; z++) begin
      for (int l = 0; l < LANES; l++) signs_now[z][l] = glue_st_in(u, z, 4, LANES * k + l) != 0;
    end

    for (int m = 0; m < NUM_MATS; m++) begin
      for (int a = 0; a < GROUP_COLS; a++) begin
        for (int b = 0; b < Z; b++) begin
          post_now[m][a*Z+b] = POST_W'(glue_post(u, m, GROUP_COLS * k + a, b));
        end
      end
    end

    port_first.rd_valid  <= 1'b1;
    port_first.rd_phase  <= PHASE_W'(k);
    port_first.rd_post   <= post_now;
    port_first.rd_desc   <= desc_now;
    port_second.rd_valid <= 1'b1;
    port_second.rd_phase <= PHASE_W'(k);
    port_second.rd_post  <= post_now;
    port_second.rd_desc  <= desc_now;
    prev_link.signs      <= signs_now;
  endtask

  // --------------------------------------------------------------------------
  // Checks of one cycle
  // --------------------------------------------------------------------------
  task automatic check_write_back(input int d, input int n, input logic wb_valid,
                                  input logic [PHASE_W-1:0] wb_phase,
                                  input delta_word_t [NUM_MATS-1:0] wb_delta);
    int   read_cycle;
    int   u;
    int   k;
    int   errors;
    logic expect_valid;
    read_cycle = n - WB_STAGE;
    u = read_cycle / NUM_PHASES;
    k = read_cycle % NUM_PHASES;
    expect_valid = 1'b0;
    if (read_cycle >= 0 && u < NUM_SLOTS && slot_read(
            u
        ) && !flushed(
            read_cycle, WB_STAGE - 1
        )) begin
      expect_valid = glue_exp_update(u, d) != 0;
    end

    if (wb_valid !== expect_valid) begin
      failed++;
      report($sformatf("proc %0d cycle %0d: wb_valid %b, expected %b", d, n, wb_valid, expect_valid
             ));
      return;
    end
    if (!expect_valid) begin
      if (read_cycle >= 0) passed++;
      return;
    end

    errors = 0;
    if (wb_phase !== PHASE_W'(k)) begin
      errors++;
      report($sformatf("proc %0d slot %0d: wb_phase %0d, expected %0d", d, u, wb_phase, k));
    end
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int a = 0; a < GROUP_COLS; a++) begin
        for (int b = 0; b < Z; b++) begin
          int expected;
          int seen;
          expected = glue_exp_delta(u, d, m, GROUP_COLS * k + a, b);
          seen     = int'(wb_delta[m][a*Z+b]);
          if (expected != 0) nonzero_deltas++;
          if (seen != expected) begin
            errors++;
            report($sformatf(
                   "proc %0d slot %0d phase %0d: delta m%0d col %0d bit %0d is %0d, expected %0d",
                   d,
                   u,
                   k,
                   m,
                   GROUP_COLS * k + a,
                   b,
                   seen,
                   expected
                   ));
          end
        end
      end
    end
    if (errors == 0) passed++;
    else failed++;
  endtask

  task automatic check_sat(input int d, input int n, input logic sat);
    int u;
    int k;
    u = n / NUM_PHASES - 2;
    k = n % NUM_PHASES;
    if (n < OUT_START || u >= NUM_SLOTS || !slot_read(u)) return;
    if (flushed(NUM_PHASES * u, NUM_PHASES + WB_STAGE)) return;

    if (int'(sat) != glue_exp_sat(u, d)) begin
      failed++;
      report($sformatf(
             "proc %0d slot %0d phase %0d: sat %b, expected %0d", d, u, k, sat, glue_exp_sat(u, d)
             ));
    end else begin
      passed++;
    end
    if (k == 0) begin
      if (glue_exp_update(u, d) != 0) updates++;
      else passthroughs++;
      if (glue_exp_sat(u, d) != 0) satisfied++;
    end
  endtask

  // The link carries the state of slot u to the read slot u+3 of the next
  // processor: signs of phase k in its cycle k, rows from its cycle 1 to 6.
  rb_rows_t held_rows[DUTS];

  task automatic check_link(input int d, input int n, input rb_rows_t rows,
                            input phase_signs_t signs);
    int u;
    int k;
    int errors;
    u = n / NUM_PHASES - 3;
    k = n % NUM_PHASES;

    // Rows of slot u-1 still stand in phase 0 of slot u
    if (k == 0 && u >= 1 && u <= NUM_SLOTS && slot_read(
            u - 1
        ) && !flushed(
            NUM_PHASES * (u - 1), LINK_START + NUM_PHASES + 1
        )) begin
      if (rows !== held_rows[d]) begin
        failed++;
        report($sformatf("proc %0d slot %0d: link rows changed in phase 0", d, u - 1));
      end else begin
        passed++;
      end
    end

    if (n < LINK_START || u >= NUM_SLOTS || !slot_read(u)) return;
    if (flushed(NUM_PHASES * u, LINK_START + NUM_PHASES + 1)) return;

    errors = 0;
    if (k == 1) begin
      for (int z = 0; z < Z; z++) begin
        for (int j = 0; j < MAX_ROWS; j++) begin
          int seen[4];
          int expected[4];
          seen[0] = int'(rows[z].rows[j].min1);
          seen[1] = int'(rows[z].rows[j].min2);
          seen[2] = int'(rows[z].rows[j].idx);
          seen[3] = int'(rows[z].parity[j]);
          for (int f = 0; f < 4; f++) expected[f] = glue_exp_st(u, d, z, f, j);
          if (seen != expected) begin
            errors++;
            report($sformatf(
                   "proc %0d slot %0d: check %0d row %0d is %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                   d,
                   u,
                   z,
                   j,
                   seen[0],
                   seen[1],
                   seen[2],
                   seen[3],
                   expected[0],
                   expected[1],
                   expected[2],
                   expected[3]
                   ));
          end
        end
      end
      held_rows[d] = rows;
    end else if (k > 1 && rows !== held_rows[d]) begin
      errors++;
      report($sformatf("proc %0d slot %0d: link rows changed in phase %0d", d, u, k));
    end

    for (int z = 0; z < Z; z++) begin
      for (int l = 0; l < LANES; l++) begin
        if (int'(signs[z][l]) != glue_exp_st(u, d, z, 4, LANES * k + l)) begin
          errors++;
          report($sformatf(
                 "proc %0d slot %0d: check %0d sign of place %0d is %b",
                 d,
                 u,
                 z,
                 LANES * k + l,
                 signs[z][l]
                 ));
        end
      end
    end

    if (errors == 0) passed++;
    else failed++;
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    passed         = 0;
    failed         = 0;
    reports        = 0;
    nonzero_deltas = 0;
    updates        = 0;
    passthroughs   = 0;
    satisfied      = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (glue_init(seed, Z, SECOND_PROC, mode) != 0) begin
      $display("FAIL reference setup");
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    load_profiles();

    rst = 1'b1;
    drive(-1);
    repeat (8) @(posedge clk);
    rst <= 1'b0;

    for (int edge_count = 0; edge_count <= RUN_CYCLES; edge_count++) begin
      @(posedge clk);
      if (edge_count > 0) begin
        check_write_back(0, edge_count - 1, port_first.wb_valid, port_first.wb_phase,
                         port_first.wb_delta);
        check_write_back(1, edge_count - 1, port_second.wb_valid, port_second.wb_phase,
                         port_second.wb_delta);
        check_sat(0, edge_count - 1, port_first.sat);
        check_sat(1, edge_count - 1, port_second.sat);
        check_link(0, edge_count - 1, next_first.rows, next_first.signs);
        check_link(1, edge_count - 1, next_second.rows, next_second.signs);
      end
      drive(edge_count);
      rst <= (edge_count >= RESET_START && edge_count < RESET_END);
    end

    if (reports > MAX_REPORTS) $display("%0d further failures not shown", reports - MAX_REPORTS);
    $display("Z %0d, %0d slots, seed %0d, mode %0d", Z, NUM_SLOTS, seed, mode);
    $display("%0d updates, %0d passthroughs, %0d satisfied, %0d nonzero deltas", updates,
             passthroughs, satisfied, nonzero_deltas);
    if (glue_summary() != 0 || updates == 0 || passthroughs == 0 || satisfied == 0) begin
      failed++;
      $display("FAIL stimulus missed a class");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
