// ============================================================================
// scw_dpi_smoke.sv : reference model through DPI-C, line to client
// ============================================================================

module scw_dpi_smoke;

  localparam int Z = 40;
  localparam int N_PROC = 12;
  localparam longint START = 100;
  localparam int FRAMES = 30;

  // --------------------------------------------------------------------------
  // Model imports
  // --------------------------------------------------------------------------
  import "DPI-C" function int scw_dpi_prof_reference(
    input int id,
    input int index,
    input int z
  );
  import "DPI-C" function void scw_dpi_prof_clear(
    input int id,
    input int rows
  );
  import "DPI-C" function void scw_dpi_prof_set_memory(
    input int id,
    input int memory
  );
  import "DPI-C" function int scw_dpi_prof_memory(input int id);
  import "DPI-C" function void scw_dpi_prof_set(
    input int id,
    input int m,
    input int j,
    input int c,
    input int nz,
    input int shift
  );
  import "DPI-C" function int scw_dpi_prof_cause(
    input int id,
    input int z
  );
  import "DPI-C" function void scw_dpi_prof_get(
    input  int id,
    input  int m,
    input  int j,
    input  int c,
    output int nz,
    output int shift
  );
  import "DPI-C" function void scw_dpi_prof_lane(
    input  int id,
    input  int z,
    input  int group,
    input  int lane,
    output int valid,
    output int mat,
    output int row,
    output int shift,
    output int edge_index
  );
  import "DPI-C" function int scw_dpi_tx_new(input int z);
  import "DPI-C" function void scw_dpi_tx_set_slot(
    input int h,
    input int slot,
    input int id,
    input int valid
  );
  import "DPI-C" function void scw_dpi_tx_start(
    input int h,
    input longint cycle,
    input int slot
  );
  import "DPI-C" function void scw_dpi_tx_block(
    input int h,
    input longint cycle,
    input bit [1023:0] data
  );
  import "DPI-C" function int scw_dpi_tx_word(
    input  int               h,
    input  longint           cycle,
    output bit     [4*Z-1:0] data
  );
  import "DPI-C" function int scw_dpi_chan_new(
    input int z,
    input real rate,
    input real ebn0_db,
    input longint seed
  );
  import "DPI-C" function int scw_dpi_chan_word(
    input  int            h,
    input  bit [ 4*Z-1:0] line,
    output bit [24*Z-1:0] llr
  );
  import "DPI-C" function int scw_dpi_rx_new(
    input int z,
    input int n_proc
  );
  import "DPI-C" function void scw_dpi_rx_set_slot(
    input int h,
    input int slot,
    input int id,
    input int valid
  );
  import "DPI-C" function void scw_dpi_rx_push(
    input int            h,
    input bit [24*Z-1:0] llr,
    input int            valid
  );
  import "DPI-C" function int scw_dpi_rx_pop(
    input  int              h,
    output bit     [1023:0] data,
    output int              marked,
    output int              at_risk,
    output longint          frame_number,
    output int              block
  );
  import "DPI-C" function longint scw_dpi_rx_counter(
    input int h,
    input int word
  );
  import "DPI-C" function int scw_dpi_rx_status(input int h);
  import "DPI-C" function void scw_dpi_free(input int h);

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    int tx, rx, channel, valid, marked, at_risk, block;
    int sent, delivered, unmatched, marked_count;
    int nz, shift, lane_valid, mat, row, lane_shift, edge_index;
    int b3_nz, b3_shift, memory_cleared, memory_set, cause_memory;
    longint frame_number;
    bit profile_ok, locked;
    bit [ 4*Z-1:0] word;
    bit [24*Z-1:0] llr;
    bit [  1023:0] data;
    bit [  1023:0] expected[$];

    // Memory-3 reference profile, and the memory field of a cleared one
    void'(scw_dpi_prof_reference(0, 2, Z));
    scw_dpi_prof_get(0, 0, 0, 0, nz, shift);
    scw_dpi_prof_lane(0, Z, 0, 0, lane_valid, mat, row, lane_shift, edge_index);
    scw_dpi_prof_clear(1, 4);
    memory_cleared = scw_dpi_prof_memory(1);
    scw_dpi_prof_set_memory(1, 3);
    memory_set = scw_dpi_prof_memory(1);
    scw_dpi_prof_set(1, 3, 2, 5, 1, 17);
    scw_dpi_prof_get(1, 3, 2, 5, b3_nz, b3_shift);
    void'(scw_dpi_prof_reference(2, 0, Z));
    scw_dpi_prof_set(2, 3, 0, 0, 1, 1);
    cause_memory = scw_dpi_prof_cause(2, Z);

    tx = scw_dpi_tx_new(Z);
    rx = scw_dpi_rx_new(Z, N_PROC);
    channel = scw_dpi_chan_new(Z, 20.0 / 24.0, 6.0, 64'd99);
    scw_dpi_tx_set_slot(tx, 0, 0, 1);
    scw_dpi_rx_set_slot(rx, 0, 0, 1);
    scw_dpi_tx_start(tx, START, 0);
    sent = 0;
    delivered = 0;
    unmatched = 0;
    marked_count = 0;

    for (longint cycle = 0; cycle < START + 72 * FRAMES; cycle++) begin
      if (cycle % 9 == 0) begin
        for (int i = 0; i < 32; i++) data[32*i+:32] = $urandom;
        scw_dpi_tx_block(tx, cycle, data);
        expected.push_back(data);
        sent++;
      end

      if (cycle >= START) begin
        valid = scw_dpi_tx_word(tx, cycle, word);
        valid = scw_dpi_chan_word(channel, word, llr);
        scw_dpi_rx_push(rx, llr, valid);
      end

      // Blocks before lock and of the priming frame never leave
      while (scw_dpi_rx_pop(
          rx, data, marked, at_risk, frame_number, block
      ) != 0) begin
        while (expected.size() > 0 && expected[0] != data) void'(expected.pop_front());
        if (expected.size() == 0) unmatched++;
        else void'(expected.pop_front());
        delivered++;
        marked_count += marked;
        if (at_risk != 0 || block >= 38 || frame_number < 1) unmatched++;
      end
    end

    profile_ok = scw_dpi_prof_cause(0, Z) == 0 && scw_dpi_prof_memory(0) == 3 && nz == 1 &&
        lane_valid == 1 && mat == 0 && row == 0 && lane_shift == shift && edge_index == 0 &&
        memory_cleared == 2 && memory_set == 3 && b3_nz == 1 && b3_shift == 17 && cause_memory == 6;
    locked = (scw_dpi_rx_status(rx) & 1) == 1;
    if (profile_ok && locked && delivered > 150 && unmatched == 0 && marked_count == 0)
      $display("PASS DPI smoke: memory 3, %0d sent, %0d delivered", sent, delivered);
    else
      $display(
          "FAIL DPI smoke: memory 3, profile calls %0d, %0d sent, %0d delivered, %0d unmatched, %0d marked",
          profile_ok,
          sent,
          delivered,
          unmatched,
          marked_count
      );
    scw_dpi_free(tx);
    scw_dpi_free(rx);
    scw_dpi_free(channel);
    $finish;
  end

endmodule
