// ============================================================================
// tb_activity.sv : processor clock-gate and delay-line activity monitor
// ============================================================================

/* verilator lint_off DECLFILENAME */

package tb_activity_pkg;

  import scw_pkg::*;

  // Counting window, in simulation time
  bit              enabled = 0;
  bit              listing = 0;
  longint unsigned window_start = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned window_stop = 64'hFFFF_FFFF_FFFF_FFFF;

  // Per processor totals
  int              gates        [N_PROC];
  longint unsigned gate_clocks  [N_PROC];
  int              rams         [N_PROC];
  longint unsigned ram_reads    [N_PROC];
  longint unsigned ram_writes   [N_PROC];
  int              outside_gates = 0;

  function automatic bit counting(longint unsigned now);
    return enabled && now >= window_start && now < window_stop;
  endfunction

  // Processor of an instance path, from the first scope whose name holds
  // "proc" and a number, or -1
  function automatic int processor_of(string path);
    int    start = 0;
    string scope;
    for (int i = 0; i <= path.len(); i++) begin
      if (i < path.len() && path.getc(i) != ".") continue;
      scope = path.substr(start, i - 1);
      start = i + 1;
      if (!has_proc(scope)) continue;
      begin
        int digits_end = scope.len();
        int digits_start;
        if (scope.getc(scope.len() - 1) == "]") digits_end = scope.len() - 1;
        digits_start = digits_end;
        while (digits_start > 0 && scope.getc(digits_start - 1) >= "0" &&
               scope.getc(digits_start - 1) <= "9")
          digits_start--;
        if (digits_start < digits_end) return scope.substr(digits_start, digits_end - 1).atoi();
      end
    end
    return -1;
  endfunction

  function automatic bit has_proc(string scope);
    for (int i = 0; i + 4 <= scope.len(); i++) if (scope.substr(i, i + 3) == "proc") return 1;
    return 0;
  endfunction

  function automatic real fraction(longint unsigned count, longint unsigned total);
    return total == 0 ? 0.0 : real'(count) / real'(total);
  endfunction

endpackage

// ============================================================================
// Clock gate
// ============================================================================
module tb_activity_gate (
    input logic clk,
    input logic enable,
    input logic test_enable
);

  import tb_activity_pkg::*;

  int              processor = -1;
  longint unsigned clocks = 0;
  longint unsigned cycles = 0;

  initial begin
    processor = processor_of($sformatf("%m"));
    if (processor >= 0 && processor < scw_pkg::N_PROC) gates[processor]++;
    else outside_gates++;
  end

  always @(posedge clk) begin
    if (processor >= 0 && counting($time)) begin
      cycles++;
      if (enable === 1'b1 || test_enable === 1'b1) begin
        clocks++;
        gate_clocks[processor]++;
      end
    end
  end

  final begin
    if (listing && processor >= 0)
      $display("activity: gate %m processor=%0d clocks=%0d cycles=%0d", processor, clocks, cycles);
  end

endmodule

// ============================================================================
// Delay-line RAM
// ============================================================================
module tb_activity_ram (
    input logic clk,
    input logic we,
    input logic re
);

  import tb_activity_pkg::*;

  int              processor = -1;
  longint unsigned reads = 0;
  longint unsigned writes = 0;
  longint unsigned cycles = 0;

  initial begin
    processor = processor_of($sformatf("%m"));
    if (processor >= scw_pkg::N_PROC) processor = -1;
    if (processor >= 0) rams[processor]++;
  end

  always @(posedge clk) begin
    if (processor >= 0 && counting($time)) begin
      cycles++;
      if (re === 1'b1) begin
        reads++;
        ram_reads[processor]++;
      end
      if (we === 1'b1) begin
        writes++;
        ram_writes[processor]++;
      end
    end
  end

  final begin
    if (listing && processor >= 0)
      $display("activity: ram %m processor=%0d reads=%0d writes=%0d cycles=%0d", processor, reads,
               writes, cycles);
  end

endmodule

// ============================================================================
// Window, snapshot reads and report
// ============================================================================
module tb_activity_report
  import scw_pkg::*;
  import scw_regmap_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [ADDR_W-1:0] paddr,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [DATA_W-1:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [DATA_W-1:0] prdata,
    input logic              pready,
    input logic              pslverr,
    input logic              m_axis_tvalid
);

  import tb_activity_pkg::*;

  localparam int NUM_BINS = N_PROC + 1;

  longint unsigned delay = 0;
  longint unsigned length = 0;
  longint unsigned cycles = 0;
  longint unsigned since_delivery = 0;
  bit              delivered = 0;
  int              bin;

  // Words of the last snapshot and of the last one read whole
  int              snapshots = 0;
  longint unsigned updates = 0;
  longint unsigned bin_values[NUM_BINS];
  bit              updates_read = 0;
  bit              bins_read[NUM_BINS];
  int              whole_snapshot = -1;
  longint unsigned whole_updates = 0;
  longint unsigned whole_rows = 0;

  function automatic bit whole(bit seen[NUM_BINS]);
    foreach (seen[i]) if (!seen[i]) return 0;
    return 1;
  endfunction

  initial begin
    enabled = $test$plusargs("activity_from=");
    listing = $test$plusargs("activity_list");
    void'($value$plusargs("activity_from=%d", delay));
    void'($value$plusargs("activity_cycles=%d", length));
    foreach (bins_read[i]) bins_read[i] = 0;
  end

  // Window from the first delivery
  // The window edges are set one time step ahead, so every bound instance
  // sees the same edge whatever order the posedge blocks run in.
  always @(posedge clk) begin
    if (enabled) begin
      if (counting($time)) begin
        cycles++;
        if (length != 0 && cycles == length) window_stop = $time + 1;
      end
      if (!delivered && rst_n === 1'b1 && m_axis_tvalid === 1'b1) delivered = 1;
      if (delivered && window_start == 64'hFFFF_FFFF_FFFF_FFFF) begin
        if (since_delivery == delay) window_start = $time + 1;
        since_delivery++;
      end
    end
  end

  // Snapshot words as read
  always @(posedge clk) begin
    if (rst_n === 1'b1 && psel && penable && pready === 1'b1 && !pslverr) begin
      if (pwrite && paddr == REG_SNAP && pstrb[1:0] == 2'b11 && pwdata[SNAP_TAKE]) begin
        snapshots++;
        updates_read = 0;
        foreach (bins_read[i]) bins_read[i] = 0;
      end
      if (!pwrite && paddr == REG_CNT_BASE + ADDR_W'(4 * CNT_UPDATES)) begin
        updates = prdata;
        updates_read = 1;
      end
      if (!pwrite && paddr >= REG_HIST_BASE && paddr < REG_HIST_BASE + ADDR_W'(4 * NUM_BINS)) begin
        bin = int'(paddr - REG_HIST_BASE) / 4;
        bin_values[bin] = prdata;
        bins_read[bin] = 1;
      end
      if (snapshots > 0 && updates_read && whole(bins_read)) begin
        whole_snapshot = snapshots;
        whole_updates = updates;
        whole_rows = 0;
        foreach (bin_values[i]) whole_rows += bin_values[i];
      end
    end
  end

  final begin
    longint unsigned clocks;
    longint unsigned reads;
    longint unsigned writes;
    int              gate_count;
    int              ram_count;
    clocks = 0;
    reads = 0;
    writes = 0;
    gate_count = 0;
    ram_count = 0;
    if (enabled) begin
      for (int p = 0; p < N_PROC; p++) begin
        clocks += gate_clocks[p];
        reads += ram_reads[p];
        writes += ram_writes[p];
        gate_count += gates[p];
        ram_count += rams[p];
        $display("activity: processor=%0d gate_clock_fraction=%0.4f delay_access_fraction=%0.4f",
                 p, fraction(gate_clocks[p], longint'(gates[p]) * cycles),
                 fraction(ram_reads[p] + ram_writes[p], 2 * longint'(rams[p]) * cycles));
      end
      $display("activity: gate_clock_fraction=%0.4f delay_access_fraction=%0.4f",
               fraction(clocks, longint'(gate_count) * cycles),
               fraction(reads + writes, 2 * longint'(ram_count) * cycles));
      $display("activity: delay_read_fraction=%0.4f delay_write_fraction=%0.4f",
               fraction(reads, longint'(ram_count) * cycles),
               fraction(writes, longint'(ram_count) * cycles));
      $display("activity: cycles=%0d gates=%0d delay_rams=%0d other_gates=%0d", cycles,
               gate_count, ram_count, outside_gates);
      if (whole_snapshot > 0)
        $display("activity: mean_iterations=%0.4f updates=%0d row_blocks=%0d snapshot=%0d",
                 fraction(whole_updates, whole_rows), whole_updates, whole_rows, whole_snapshot);

      // A figure that was not measured fails the run
      if (cycles == 0) $error("activity: counting never started");
      else if (length != 0 && cycles < length)
        $error("activity: run ended %0d cycles into a window of %0d", cycles, length);
      if (gate_count == 0 || ram_count == 0)
        $error("activity: no processor clock gate or delay line found");
      if (whole_snapshot < 0) $error("activity: no snapshot with UPDATES and every bin read");
    end
  end

endmodule

/* verilator lint_on DECLFILENAME */

bind scw_clkgate tb_activity_gate u_activity (
    .clk        (clk),
    .enable     (enable),
    .test_enable(test_enable)
);

bind scw_ram_1r1w tb_activity_ram u_activity (
    .clk(clk),
    .we (we),
    .re (re)
);

bind scw_top tb_activity_report u_activity (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .m_axis_tvalid(m_axis_tvalid)
);
