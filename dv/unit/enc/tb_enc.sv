// ============================================================================
// tb_enc.sv : encoder testbench against the reference encoder
// ============================================================================

module tb_enc;
  import scw_pkg::*;

  import "DPI-C" function void tb_enc_init(
    input int z,
    input int seed,
    input int switch_every,
    input int choice0,
    input int choice1
  );
  import "DPI-C" function int tb_enc_rows(input int slot);
  import "DPI-C" function int tb_enc_memory(input int slot);
  import "DPI-C" function void tb_enc_lane(
    input  int slot,
    input  int group,
    input  int lane,
    output int valid,
    output int mat,
    output int row,
    output int shift
  );
  import "DPI-C" function void tb_enc_restart();
  import "DPI-C" function void tb_enc_word(
    output bit [WORD_BITS-1:0] data,
    output int phase,
    output int pos,
    output int slot,
    output int chain_start,
    output int term
  );
  import "DPI-C" function void tb_enc_check(
    input bit [WORD_BITS-1:0] data,
    input int phase,
    input int pos,
    input int slot,
    input int chain_start,
    input int term
  );
  import "DPI-C" function int tb_enc_pending();
  import "DPI-C" function void tb_enc_report(
    output int passed,
    output int failed
  );

  localparam int LATENCY = 9;

  logic clk;
  logic rst;

  scw_cfg_if cfg ();
  scw_txword_if in_word ();
  scw_txword_if out_word ();

  scw_enc u_dut (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .in (in_word),
      .out(out_word)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Profiles
  // --------------------------------------------------------------------------
  task automatic load_slots();
    for (int s = 0; s < 2; s++) begin
      cfg.prof[s].memory    = MEM_W'(tb_enc_memory(s));
      cfg.prof[s].rows      = 3'(tb_enc_rows(s));
      cfg.prof[s].num_edges = '0;
      for (int k = 0; k < NUM_PHASES; k++) begin
        for (int l = 0; l < LANES; l++) begin
          int valid, mat, row, shift;
          tb_enc_lane(s, k, l, valid, mat, row, shift);
          cfg.prof[s].lanes[k][l] = '{
              valid: valid[0],
              mat: MAT_W'(mat),
              row: ROW_W'(row),
              shift: SHIFT_W'(shift)
          };
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Driver and monitor
  // --------------------------------------------------------------------------
  bit                 running;
  bit [WORD_BITS-1:0] word_data;
  int phase, pos, slot, chain_start, term;
  int cycles;

  always @(posedge clk) begin
    if (out_word.valid) begin
      tb_enc_check(out_word.data, int'(out_word.phase), int'(out_word.pos), int'(out_word.slot),
                   int'(out_word.chain_start), int'(out_word.term));
    end
    if (running) begin
      tb_enc_word(word_data, phase, pos, slot, chain_start, term);
      in_word.valid       <= 1'b1;
      in_word.data        <= word_data;
      in_word.phase       <= PHASE_W'(phase);
      in_word.pos         <= POS_W'(pos);
      in_word.slot        <= slot[0];
      in_word.chain_start <= chain_start[0];
      in_word.term        <= term[0];
    end else begin
      in_word.valid <= 1'b0;
      in_word.data  <= '0;
    end
  end

  // Controls change on the falling edge, away from the sampling edge.
  task automatic run_for(int count);
    @(negedge clk);
    running = 1'b1;
    repeat (count) @(negedge clk);
    running = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int seed;
  int frames;
  int choice0, choice1;
  int passed, failed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    if (!$value$plusargs("prof0=%d", choice0)) choice0 = 0;
    if (!$value$plusargs("prof1=%d", choice1)) choice1 = 1;
    tb_enc_init(Z, seed, 2, choice0, choice1);
    cfg.tx_en         = 1'b1;
    cfg.rx_en         = 1'b0;
    cfg.tx_rst        = 1'b0;
    cfg.rx_rst        = 1'b0;
    cfg.tx_start_slot = 1'b0;
    cfg.slot_valid    = 2'b11;
    cfg.iters         = '0;
    cfg.offset        = '0;
    load_slots();
    running       = 1'b0;
    in_word.valid = 1'b0;

    rst           = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);

    // Back-to-back chains under both profiles, then a reset in mid-chain and
    // a new chain from the first cycle after it
    run_for((frames + 5) * WORDS_PER_FRAME + 29);
    rst = 1'b1;
    @(negedge clk);
    @(negedge clk);
    tb_enc_restart();
    rst = 1'b0;
    run_for(frames * WORDS_PER_FRAME);
    repeat (LATENCY + 2) @(negedge clk);
    if (tb_enc_pending() != 0) $display("FAIL %0d words never left", tb_enc_pending());

    tb_enc_report(passed, failed);
    if (tb_enc_pending() != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "encoder test failed");
    $finish;
  end

endmodule
