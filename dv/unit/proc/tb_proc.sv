// ============================================================================
// tb_proc.sv : processor testbench against the reference row-block update
// ============================================================================

module tb_proc;
  import scw_pkg::*;

`ifndef TB_SLOTS
  `define TB_SLOTS 200
`endif
`ifndef TB_SECOND_PROC
  `define TB_SECOND_PROC 1
`endif

  localparam int NUM_SLOTS = `TB_SLOTS;
  localparam int SECOND_PROC = `TB_SECOND_PROC;
  localparam int DUTS = 2;
  localparam int WB_STAGE = 2 * NUM_PHASES + WB_LAG;
  localparam int OUT_START = 2 * NUM_PHASES;
  localparam int LINK_START = 3 * NUM_PHASES;
  localparam int LAST_STAGE = LINK_START - 1;
  localparam int RUN_CYCLES = NUM_PHASES * NUM_SLOTS + LINK_START + NUM_PHASES + 1;
  localparam int MAX_REPORTS = 10;

  // One slot is left unread, and a reset pulse in its middle flushes the
  // updates still in flight.
  localparam int RESET_SLOT = NUM_SLOTS / 2;
  localparam int RESET_START = NUM_PHASES * RESET_SLOT + 2;
  localparam int RESET_END = RESET_START + 3;

  // The gates are held open by the control bit and then by the scan input,
  // each switched in the middle of a slot.
  localparam int OPEN_START = NUM_PHASES * (NUM_SLOTS * 5 / 8) + 3;
  localparam int OPEN_END = NUM_PHASES * (NUM_SLOTS * 6 / 8) + 3;
  localparam int SCAN_START = NUM_PHASES * (NUM_SLOTS * 6 / 8 + 2) + 4;
  localparam int SCAN_END = NUM_PHASES * (NUM_SLOTS * 7 / 8) + 1;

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
  import "DPI-C" function int glue_flag(
    input int u,
    input int dut,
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
  import "DPI-C" function int glue_exp_read(
    input int u,
    input int dut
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
  logic scan_en;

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
      .clk    (clk),
      .rst    (rst),
      .scan_en(scan_en),
      .cfg    (cfg.unit),
      .port   (port_first.proc),
      .prev   (prev_link.dst),
      .next   (next_first.src)
  );

  scw_proc #(
      .PROC_INDEX(SECOND_PROC)
  ) u_second (
      .clk    (clk),
      .rst    (rst),
      .scan_en(scan_en),
      .cfg    (cfg.unit),
      .port   (port_second.proc),
      .prev   (prev_link.dst),
      .next   (next_second.src)
  );

  // Gate and delay-line enables, which must all be low while a processor
  // has no row block to read in any of its stages
  localparam int ENABLES = 16;

  logic [ENABLES-1:0] enables[DUTS];

  assign enables[0] = {
    u_first.gate_read,
    u_first.gate_check,
    u_first.gate_acc,
    u_first.gate_hold,
    u_first.gate_new,
    u_first.gate_out,
    u_first.gate_link,
    u_first.gate_msg,
    u_first.gate_delta,
    u_first.gate_back,
    u_first.gate_sum,
    u_first.old_write,
    u_first.new_write,
    u_first.line_read,
    u_first.link_write,
    u_first.link_read
  };
  assign enables[1] = {
    u_second.gate_read,
    u_second.gate_check,
    u_second.gate_acc,
    u_second.gate_hold,
    u_second.gate_new,
    u_second.gate_out,
    u_second.gate_link,
    u_second.gate_msg,
    u_second.gate_delta,
    u_second.gate_back,
    u_second.gate_sum,
    u_second.old_write,
    u_second.new_write,
    u_second.line_read,
    u_second.link_write,
    u_second.link_read
  };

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
  int idle;
  int stops;
  int satisfied;
  int idle_cycles;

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
    cfg.gate_open     = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus of one cycle
  // --------------------------------------------------------------------------
  rb_desc_t desc_now;
  rb_desc_t desc_second;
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
      desc_now.early_stop = glue_flag(u, 0, 0) != 0;
      desc_now.prev_sat = glue_flag(u, 0, 1) != 0;
      desc_now.stop = glue_flag(u, 0, 2) != 0;
      desc_second = desc_now;
      desc_second.prev_sat = glue_flag(u, 1, 1) != 0;
      desc_second.stop = glue_flag(u, 1, 2) != 0;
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
    port_second.rd_desc  <= desc_second;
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
      else if (glue_exp_read(u, d) != 0) stops++;
      else idle++;
      if (glue_exp_sat(u, d) != 0) satisfied++;
    end
  endtask

  // The link carries the state of slot u to the read slot u+3 of the next
  // processor: signs of phase k in its cycle k, rows from its cycle 1 to 6.
  // A slot that the processor did not update loads neither, so the rows and
  // signs of the slot before stand on.
  rb_rows_t     held_rows [DUTS];
  rb_rows_t     last_rows [DUTS];
  phase_signs_t last_signs[DUTS];

  task automatic check_link(input int d, input int n, input rb_rows_t rows,
                            input phase_signs_t signs);
    int u;
    int k;
    int errors;
    u = n / NUM_PHASES - 3;
    k = n % NUM_PHASES;
    errors = 0;

    // Rows of slot u-1 still stand in phase 0 of slot u
    if (k == 0 && u >= 1 && u <= NUM_SLOTS && slot_read(
            u - 1
        ) && !flushed(
            NUM_PHASES * (u - 1), LINK_START + NUM_PHASES + 1
        ) && glue_exp_update(
            u - 1, d
        ) != 0) begin
      if (rows !== held_rows[d]) begin
        errors++;
        report($sformatf("proc %0d slot %0d: link rows changed in phase 0", d, u - 1));
      end
    end

    if (n >= LINK_START && u < NUM_SLOTS && slot_read(u) && !flushed(
            NUM_PHASES * u, LINK_START + NUM_PHASES + 1
        )) begin
      if (glue_exp_update(u, d) == 0) begin
        if (k >= 1 && rows !== last_rows[d]) begin
          errors++;
          report($sformatf("proc %0d slot %0d: link rows loaded without an update", d, u));
        end
        if (signs !== last_signs[d]) begin
          errors++;
          report($sformatf("proc %0d slot %0d: link signs read without an update", d, u));
        end
      end else begin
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
      end
      if (errors == 0) passed++;
    end

    if (errors != 0) failed++;
    last_rows[d]  = rows;
    last_signs[d] = signs;
  endtask

  // A processor that reads none of the row blocks in its stages, from the
  // read port to the link line read, enables no gate and no delay line.
  task automatic check_idle(input int d, input int n, input logic [ENABLES-1:0] seen);
    logic busy;
    busy = 1'b0;
    for (int c = n - LAST_STAGE; c <= n; c++) begin
      if (c >= 0 && c / NUM_PHASES < NUM_SLOTS && slot_read(c / NUM_PHASES)) begin
        if (glue_exp_read(c / NUM_PHASES, d) != 0) busy = 1'b1;
      end
    end
    if (busy) return;
    idle_cycles++;
    if (seen != '0) begin
      failed++;
      report($sformatf("proc %0d cycle %0d: enables %b while idle", d, n, seen));
    end else begin
      passed++;
    end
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
    idle           = 0;
    stops          = 0;
    satisfied      = 0;
    idle_cycles    = 0;
    scan_en        = 1'b0;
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
        if (SECOND_PROC != N_PROC - 1) begin
          check_link(1, edge_count - 1, next_second.rows, next_second.signs);
        end
        check_idle(0, edge_count - 1, enables[0]);
        check_idle(1, edge_count - 1, enables[1]);
      end
      drive(edge_count);
      rst <= (edge_count >= RESET_START && edge_count < RESET_END);
      cfg.gate_open <= (edge_count >= OPEN_START && edge_count < OPEN_END);
      scan_en <= (edge_count >= SCAN_START && edge_count < SCAN_END);
    end

    if (reports > MAX_REPORTS) $display("%0d further failures not shown", reports - MAX_REPORTS);
    $display("Z %0d, %0d slots, seed %0d, mode %0d", Z, NUM_SLOTS, seed, mode);
    $display("%0d updates, %0d stops, %0d idle, %0d satisfied, %0d nonzero deltas", updates,
             stops, idle, satisfied, nonzero_deltas);
    $display("%0d idle cycles checked", idle_cycles);
    if (glue_summary() != 0 || updates == 0 || stops == 0 || idle == 0 || satisfied == 0 ||
        idle_cycles == 0) begin
      failed++;
      $display("FAIL stimulus missed a class");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
