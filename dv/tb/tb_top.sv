// ============================================================================
// tb_top.sv : top-level testbench of the FEC lane
// ============================================================================

`ifndef TB_TX_PATH
`define TB_TX_PATH 1
`endif
`ifndef TB_HISTOGRAM
`define TB_HISTOGRAM 1
`endif

module tb_top;

  import scw_pkg::*;
  import scw_regmap_pkg::*;
  import tb_pkg::*;

  localparam int TX_PATH = `TB_TX_PATH;
  localparam int HISTOGRAM = `TB_HISTOGRAM;
  localparam int HALF_CYCLE = 1302;
  localparam int RATE_5_6 = 0;
  localparam int RATE_7_8 = 1;
  localparam int RATE_5_6_M3 = 2;
  localparam int RATE_7_8_M3 = 3;

  // Receive timing from the closing word of a position's aligned word 0. The
  // position takes its DEC values in its tag cycle, 18 cycles after that
  // word, and enters the window one slot later. It leaves in slot
  // p + 3 N_PROC + 4 from entry, and the first block whose last bit lies in
  // it leaves the client port 26 cycles after the last cycle of that slot,
  // each further one a cycle later.
  localparam int TAG_DELAY = ENTRY_DELAY;
  localparam int WINDOW_ENTRY_DELAY = TAG_DELAY + NUM_PHASES;
  localparam int EXIT_SLOTS = 3 * N_PROC + 4;
  localparam int EXIT_TO_CLIENT = 26;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 200_000;

  always #HALF_CYCLE clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle >= watchdog) $fatal(1, "watchdog: test still running at cycle %0d", cycle);
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                 irq;
  logic [ CLIENT_W-1:0] s_axis_tdata;
  logic                 s_axis_tvalid;
  logic                 s_axis_tready;
  logic [WORD_BITS-1:0] tx_data;
  logic                 tx_valid;
  logic [ LLR_BITS-1:0] rx_llr;
  logic                 rx_valid;
  logic [ CLIENT_W-1:0] m_axis_tdata;
  logic                 m_axis_tvalid;
  logic                 m_axis_tuser;
  logic                 scan_en = 1'b0;

  tb_apb_bfm apb (.clk(clk));

  scw_top #(
      .TX_PATH  (TX_PATH),
      .HISTOGRAM(HISTOGRAM)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (apb.paddr),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (irq),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .tx_data      (tx_data),
      .tx_valid     (tx_valid),
      .rx_llr       (rx_llr),
      .rx_valid     (rx_valid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tuser (m_axis_tuser),
      .scan_en      (scan_en)
  );

  tb_client_src source (
      .clk   (clk),
      .cycle (cycle),
      .tready(s_axis_tready),
      .tvalid(s_axis_tvalid),
      .tdata (s_axis_tdata)
  );

  tb_client_sink sink (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_axis_tvalid),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser)
  );

  tb_line line (
      .clk     (clk),
      .cycle   (cycle),
      .tx_data (tx_data),
      .tx_valid(tx_valid),
      .rx_llr  (rx_llr),
      .rx_valid(rx_valid)
  );

  tb_cover coverage (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (apb.paddr),
      .psel            (apb.psel),
      .penable         (apb.penable),
      .pwrite          (apb.pwrite),
      .pwdata          (apb.pwdata),
      .pstrb           (apb.pstrb),
      .prdata          (apb.prdata),
      .pready          (apb.pready),
      .pslverr         (apb.pslverr),
      .s_axis_tready   (s_axis_tready),
      .tx_data         (tx_data),
      .tx_valid        (tx_valid),
      .scan_en         (scan_en),
      .line_offset     (line.bit_offset),
      .line_bursts     (line.bursts),
      .line_burst_kind (line.burst_kind),
      .line_burst_words(line.burst_words)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  string           test_name;
  int unsigned     seed = 1;
  int              errors = 0;
  block_scoreboard sb;

  // Model handles and profile ids
  int              tx_model = -1;
  int              rx_model = -1;
  int              chan = -1;
  localparam int PROF_5_6 = 0;
  localparam int PROF_7_8 = 1;
  localparam int PROF_5_6_M3 = 2;
  localparam int PROF_7_8_M3 = 3;
  localparam int PROF_WORK = 4;

  // Model profile of each slot's last load, -1 when none
  int          slot_id[2] = '{-1, -1};

  // Register shadows from accepted APB writes
  logic [31:0] ctrl_q = '0;
  logic [31:0] dec_q;
  bit          rst_q = 1'b1;

  // Set once a DEC write has passed EARLY_STOP to the current receive model
  bit          stop_enabled = 0;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // ==========================================================================
  // Port rules in every test
  // ==========================================================================
  int unsigned rule_errors = 0;
  bit          reset_seen = 0;

  // Registered outputs are judged from the second edge of a reset, because a
  // synchronous reset needs one edge to reach them.
  always @(posedge clk) begin
    bit in_reset;
    in_reset   = !rst_n && reset_seen;
    reset_seen = !rst_n;
    if (!rst_n && apb.pready !== 1'b0) begin
      rule_errors++;
      if (rule_errors <= 8) $error("rules: pready high at cycle %0d with rst_n low", cycle);
    end
    if ((in_reset || (rst_n && (TX_PATH == 0 || ctrl_q[CTRL_TX_SRST] || !ctrl_q[CTRL_TX_EN]))) &&
        s_axis_tready !== 1'b0) begin
      rule_errors++;
      if (rule_errors <= 8)
        $error("rules: s_axis_tready high at cycle %0d with the TX path in reset or off", cycle);
    end
    if ((in_reset || (rst_n && (TX_PATH == 0 || ctrl_q[CTRL_TX_SRST] || !ctrl_q[CTRL_TX_EN]))) &&
        tx_valid !== 1'b0) begin
      rule_errors++;
      if (rule_errors <= 8)
        $error("rules: tx_valid high at cycle %0d with the TX path in reset or off", cycle);
    end
    if ((in_reset || (rst_n && ctrl_q[CTRL_RX_SRST])) && m_axis_tvalid !== 1'b0) begin
      rule_errors++;
      if (rule_errors <= 8)
        $error("rules: m_axis_tvalid high at cycle %0d with the RX path in reset", cycle);
    end
    if (TX_PATH == 0 && rst_n && tx_data !== '0) begin
      rule_errors++;
      if (rule_errors <= 8) $error("rules: tx_data nonzero in a receive-only build");
    end
  end

  // ==========================================================================
  // TX path against the model
  // ==========================================================================
  bit              tx_running = 0;
  int unsigned     tx_words = 0;
  int unsigned     tx_mismatch = 0;
  int unsigned     tx_taken = 0;
  longint unsigned tx_first_word = 0;
  bit              tx_check = 1;

  // For latency, the tag of the source word whose last LLR each rx word
  // pushed into the receive model carries. Also the closing words of the
  // frames that the line fed, and the words that it sent with no source
  // word behind them.
  longint          rx_word_tag       [$];
  longint unsigned rx_word_cycle     [$];
  longint unsigned rx_words = 0;
  bit              line_closing      [longint];
  bit              line_idle         [longint];

  // Cycle of the rx word that carried each source word's last LLR, by tag
  typedef longint unsigned tag_cycles_t[longint];

  function automatic tag_cycles_t rx_cycles_by_tag();
    tag_cycles_t cycle_of;
    foreach (rx_word_tag[i]) if (rx_word_tag[i] >= 0) cycle_of[rx_word_tag[i]] = rx_word_cycle[i];
    return cycle_of;
  endfunction

  // Matching of delivered blocks against the model
  typedef struct {
    block_t data;
    bit     marked;
    bit     at_risk;
    longint frame_number;
    int     block;
  } model_block_t;

  typedef struct {
    block_t          data;
    bit              tuser;
    longint unsigned cycle;
  } dut_block_t;

  model_block_t model_q             [            $];
  dut_block_t   dut_q               [            $];
  int unsigned  rx_matched = 0;
  int unsigned  rx_mismatch = 0;
  int unsigned  rx_risk_skipped = 0;
  int unsigned  rx_risk_matched = 0;
  bit           rx_compare = 1;

  // Model frame of every marked block matched, for tests that bound where
  // markers may fall
  longint       marked_frames[$];

  // Cleared by a test whose slot writes the receive model does not follow
  bit           reg_compare = 1;

  // Counter and histogram words read after a snapshot, judged against the
  // model once every transfer before the snapshot has been matched
  typedef struct {
    int              model;
    int              snap;
    bit              hist;
    int              word;
    logic [31:0]     value;
    longint unsigned cycle;
  } snap_read_t;

  snap_read_t snap_reads[$];

  // STATUS and ERR reads by their setup cycle, ERR clears by their access
  // cycle, and every delivered block with its model frame, all judged at the
  // end of the test
  typedef struct {
    int              model;
    longint unsigned setup;
    logic [31:0]     value;
  } reg_read_t;

  typedef struct {
    int              model;
    longint unsigned access;
    logic [31:0]     bits;
  } err_clear_t;

  typedef struct {
    int              model;
    longint          frame_number;
    int              block;
    longint unsigned cycle;
    bit              at_risk;
  } delivered_t;

  reg_read_t   status_reads[$];
  reg_read_t   err_reads[$];
  err_clear_t  err_clears[$];
  delivered_t  delivered_log[$];
  int unsigned status_compared = 0;
  int unsigned armed_compared = 0;
  int unsigned err_compared = 0;

  // ARM write between its setup and access cycles
  bit              arm_waiting = 0;
  int              arm_verdict = 0;
  longint unsigned arm_setup = 0;
  int unsigned snap_compared = 0;
  int unsigned snap_differ = 0;

  always @(posedge clk) begin
    bit                 apb_done;
    bit [WORD_BITS-1:0] expected;
    int                 expected_valid;

    apb_done = rst_n && apb.psel && apb.penable && apb.pready === 1'b1;
    if (!rst_n) begin
      tx_running = 0;
      tx_taken   = 0;
      apb.block_reset();
    end

    // A handshake or line word that the port rules refuse is reported there
    // and kept away from the model, so one fault does not shift every later
    // comparison.
    if (rst_n && tx_model >= 0 && ctrl_q[CTRL_TX_EN] && !ctrl_q[CTRL_TX_SRST]) begin
      // Client handshake
      if (s_axis_tvalid && s_axis_tready) begin
        scw_dpi_tx_block(tx_model, longint'(cycle), s_axis_tdata);
        if (rx_model >= 0) scw_dpi_rx_count_at(rx_model, CNT_TX_BLOCKS, longint'(cycle), 1);
        tx_taken++;
      end

      // Line word
      if (tx_valid && !tx_running) begin
        tx_running = 1;
        tx_first_word = cycle;
        scw_dpi_tx_start(tx_model, longint'(cycle), int'(ctrl_q[CTRL_TX_SLOT]));
        tb_synd_restart();
      end
      if (tx_running && tx_check) begin
        expected_valid = scw_dpi_tx_word(tx_model, longint'(cycle), expected);
        if ((expected_valid != 0) != (tx_valid == 1'b1) || (tx_valid && expected != tx_data)) begin
          tx_mismatch++;
          if (tx_mismatch <= 4)
            $error(
                "tx: cycle %0d word %0d differs from the model (valid %0d, expected %0d)",
                cycle,
                cycle - tx_first_word,
                tx_valid,
                expected_valid
            );
        end
      end
      if (tx_running && tx_valid) begin
        tb_synd_word(tx_data);
        tx_words++;
      end
    end

    // Receive input
    if (rst_n && rx_model >= 0 && ctrl_q[CTRL_RX_EN] && !ctrl_q[CTRL_RX_SRST]) begin
      scw_dpi_rx_push_at(rx_model, longint'(cycle), rx_llr, int'(rx_valid));
      rx_word_tag.push_back(line.rx_end_tag);
      rx_word_cycle.push_back(cycle);
      if (line.rx_frame_start) line_closing[longint'(cycle)+1] = 1;
      if (!line.rx_source) line_idle[longint'(cycle)] = 1;
      rx_words++;
    end

    // Deliveries
    if (rst_n && m_axis_tvalid === 1'b1) begin
      dut_block_t entry;
      entry.data  = m_axis_tdata;
      entry.tuser = m_axis_tuser;
      entry.cycle = cycle;
      dut_q.push_back(entry);
    end
    if (rx_model >= 0) begin
      model_block_t entry;
      bit [CLIENT_W-1:0] data;
      int marked, at_risk, block;
      longint frame_number;
      while (scw_dpi_rx_pop(
          rx_model, data, marked, at_risk, frame_number, block
      ) != 0) begin
        entry.data = data;
        entry.marked = marked != 0;
        entry.at_risk = at_risk != 0;
        entry.frame_number = frame_number;
        entry.block = block;
        model_q.push_back(entry);
        if (sb != null) sb.add_model(entry.data, entry.marked, rx_model, frame_number, block);
      end
    end
    if (rx_compare) match_blocks();

    // Register shadows and model events at accepted writes
    if (apb_done && apb.pwrite && !apb.pslverr) begin
      case (apb.paddr)
        REG_CTRL: begin
          logic [31:0] next;
          next = ctrl_q;
          for (int b = 0; b < 4; b++) if (apb.pstrb[b]) next[8*b+:8] = apb.pwdata[8*b+:8];
          if (next[CTRL_TX_SRST] && !ctrl_q[CTRL_TX_SRST] && tx_model >= 0) begin
            scw_dpi_tx_reset(tx_model);
            tx_running = 0;
          end
          if (ctrl_q[CTRL_TX_EN] && !next[CTRL_TX_EN] && !ctrl_q[CTRL_TX_SRST] && tx_model >= 0)
          begin
            scw_dpi_tx_reset(tx_model);
            tx_running = 0;
          end
          if (next[CTRL_RX_SRST] && !ctrl_q[CTRL_RX_SRST] && rx_model >= 0)
            scw_dpi_rx_reset_at(rx_model, longint'(cycle) + 1);
          ctrl_q = next;
        end
        REG_DEC: begin
          logic [31:0] next;
          next = dec_q;
          for (int b = 0; b < 4; b++) if (apb.pstrb[b]) next[8*b+:8] = apb.pwdata[8*b+:8];
          dec_q = next;
          if (rx_model >= 0) begin
            // The model numbers the words that it was given, from zero
            // again after rst_n, when the testbench makes a new one.
            scw_dpi_rx_set_dec(rx_model, scw_dpi_rx_words(rx_model) - TAG_DELAY,
                               int'(dec_q[3:0]),
                               int'(dec_q[9:8]), int'(dec_q[DEC_EARLY_STOP]));
            if (dec_q[DEC_EARLY_STOP]) stop_enabled = 1;
          end
        end
        // Writes act at the end of the access cycle, the cycle of apb_done
        REG_SNAP: begin
          if (apb.pwdata[SNAP_TAKE] && apb.pstrb[1:0] == 2'b11 && rx_model >= 0)
            scw_dpi_rx_snapshot(rx_model, longint'(cycle), int'(apb.pwdata[SNAP_CLEAR]));
        end
        default: ;
      endcase
    end
    // Receive status and error bits
    if (apb_done && !apb.pslverr && rx_model >= 0 && reg_compare &&
        apb.paddr inside {REG_STATUS, REG_ERR}) begin
      reg_read_t  entry;
      err_clear_t clear;
      entry.model = rx_model;
      entry.setup = cycle - 1;
      entry.value = apb.prdata;
      if (!apb.pwrite && apb.paddr == REG_STATUS) status_reads.push_back(entry);
      if (!apb.pwrite && apb.paddr == REG_ERR) err_reads.push_back(entry);
      if (apb.pwrite && apb.paddr == REG_ERR) begin
        clear.model  = rx_model;
        clear.access = cycle;
        for (int b = 0; b < 4; b++) clear.bits[8*b+:8] = apb.pstrb[b] ? apb.pwdata[8*b+:8] : 8'h0;
        err_clears.push_back(clear);
      end
    end

    // Snapshot words as read
    if (apb_done && !apb.pwrite && !apb.pslverr && rx_model >= 0) begin
      snap_read_t entry;
      entry.model = rx_model;
      entry.snap  = scw_dpi_rx_snap_count(rx_model) - 1;
      entry.value = apb.prdata;
      entry.cycle = cycle;
      if (apb.paddr >= REG_CNT_BASE && apb.paddr < REG_CNT_BASE + 16'(4 * NUM_CNT_WORDS)) begin
        entry.hist = 0;
        entry.word = int'(apb.paddr - REG_CNT_BASE) / 4;
        snap_reads.push_back(entry);
      end
      if (HISTOGRAM != 0 && apb.paddr >= REG_HIST_BASE &&
          apb.paddr < REG_HIST_BASE + 16'(4 * (N_PROC + 1))) begin
        entry.hist = 1;
        entry.word = int'(apb.paddr - REG_HIST_BASE) / 4;
        snap_reads.push_back(entry);
      end
    end

    // An arm is judged in its setup cycle, after the frame start of that
    // cycle, and the design's answer comes with the access that follows.
    if (rst_n && apb.psel && !apb.penable && apb.pwrite && apb.paddr == REG_ARM &&
        apb.pstrb[1:0] == 2'b11 && tx_model >= 0) begin
      arm_verdict = scw_dpi_tx_arm_write(tx_model, longint'(cycle), int'(apb.pwdata[0]),
                                         int'(apb.pwdata[11:8]));
      arm_setup = cycle;
      arm_waiting = 1;
    end else if (apb_done && arm_waiting) begin
      arm_waiting = 0;
      if ((arm_verdict != 0) == apb.pslverr)
        fail($sformatf(
             "arm: setup cycle %0d slot %0d lead %0d, model %s, design %s",
             arm_setup,
             apb.pwdata[0],
             apb.pwdata[11:8],
             arm_verdict != 0 ? "accepts" : "refuses",
             apb.pslverr ? "refuses" : "accepts"
             ));
    end
    if (!rst_n) arm_waiting = 0;
  end

  // A transfer counts in its own cycle, with the marker that the model gives
  function automatic void count_transfer(longint unsigned when, bit marked);
    scw_dpi_rx_count_at(rx_model, CNT_RX_BLOCKS, longint'(when), 1);
    if (marked) scw_dpi_rx_count_at(rx_model, CNT_RX_MARKED, longint'(when), 1);
  endfunction

  function automatic void log_delivery(model_block_t expected, dut_block_t seen);
    delivered_t entry;
    entry.model = rx_model;
    entry.frame_number = expected.frame_number;
    entry.block = expected.block;
    entry.cycle = seen.cycle;
    entry.at_risk = expected.at_risk;
    delivered_log.push_back(entry);
  endfunction

  // Exit cycle of the first block of a block's position, from the window
  // entry delay, or -1 when the model holds no record of its frame. The
  // frame's closing word and the block's position come back too.
  function automatic longint exit_cycle(int model, longint frame_number, int block,
                                        output longint closing, output int position);
    int rows;
    int slot, valid, deliver, lock_start, blocks;
    closing = -1;
    position = -1;
    rows = scw_dpi_rx_frame_rows(model, frame_number);
    if (rows == 0 ||
        scw_dpi_rx_frame(model, frame_number, slot, valid, deliver, lock_start, closing,
                         blocks) == 0)
      return -1;
    position = (OH_BITS + CLIENT_W * block + CLIENT_W - 1) / ((NUM_COLS - rows) * Z);
    return closing + longint'(NUM_PHASES * position) + WINDOW_ENTRY_DELAY +
           longint'(NUM_PHASES * (EXIT_SLOTS + 1) - 1 + EXIT_TO_CLIENT);
  endfunction

  // Receive latency bound of the Functional Specification (section 5.8),
  // 18 N_PROC + 75 + 6d cycles. A 1,024-bit block reaches at most d
  // positions past the one whose last payload bit it holds, taken at the
  // build's smallest position of 20 information columns. The first step of
  // the bound is one cycle at bit offset 0 and none at any other, where the
  // word that carries the last LLR closes the aligner window itself.
  function automatic int latency_bound();
    int info_bits;
    int reach;
    info_bits = (NUM_COLS - MAX_ROWS) * Z;
    reach = (CLIENT_W - 1 + info_bits - 1) / info_bits;
    return 18 * N_PROC + 74 + 6 * reach + (line.bit_offset == 0 ? 1 : 0);
  endfunction

  // A block that the model marks at risk may be missing from the design, and
  // its marker is free. It is taken only from a block that leaves within a
  // slot of its exit cycle, because erased blocks of later frames carry the
  // same data.
  function automatic void match_blocks();
    while (dut_q.size() > 0 && model_q.size() > 0) begin
      model_block_t expected;
      dut_block_t   seen;
      longint       latest;
      expected = model_q[0];
      seen = dut_q[0];
      if (expected.at_risk) begin
        void'(model_q.pop_front());
        begin
          longint closing;
          int     position;
          latest = exit_cycle(rx_model, expected.frame_number, expected.block, closing,
                              position);
        end
        if (latest >= 0) latest += longint'(NUM_PHASES);
        if (seen.data == expected.data && (latest < 0 || longint'(seen.cycle) <= latest)) begin
          void'(dut_q.pop_front());
          count_transfer(seen.cycle, expected.marked);
          log_delivery(expected, seen);
          rx_risk_matched++;
        end else begin
          rx_risk_skipped++;
        end
        continue;
      end
      void'(model_q.pop_front());
      void'(dut_q.pop_front());
      count_transfer(seen.cycle, expected.marked);
      log_delivery(expected, seen);
      if (expected.marked) marked_frames.push_back(expected.frame_number);
      if (seen.data == expected.data && seen.tuser == expected.marked) begin
        rx_matched++;
      end else begin
        rx_mismatch++;
        if (rx_mismatch <= 4)
          $error(
              "rx: cycle %0d block of frame %0d slot %0d: data %s, tuser %0d expected %0d",
              seen.cycle,
              expected.frame_number,
              expected.block,
              seen.data == expected.data ? "equal" : "differs",
              seen.tuser,
              expected.marked
          );
      end
    end
  endfunction

  // ==========================================================================
  // Setup helpers
  // ==========================================================================
  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_block(int unsigned cycles = 8);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    ctrl_q = '0;
    dec_q  = 32'((1 << DEC_OFFSET_LSB) | N_PROC);
    @(posedge clk);
  endtask

  // Models, channel and profiles. The channel takes the code rate of prof.
  task automatic setup_models(real ebn0, int prof);
    void'(scw_dpi_prof_reference(PROF_5_6, RATE_5_6, Z));
    void'(scw_dpi_prof_reference(PROF_7_8, RATE_7_8, Z));
    void'(scw_dpi_prof_reference(PROF_5_6_M3, RATE_5_6_M3, Z));
    void'(scw_dpi_prof_reference(PROF_7_8_M3, RATE_7_8_M3, Z));
    tx_model = TX_PATH ? scw_dpi_tx_new(Z) : -1;
    renew_rx_model();
    slot_id = '{-1, -1};
    // A negative Eb/N0 asks for a clean line, which the channel gives at
    // 30 dB because every LLR then saturates.
    chan = scw_dpi_chan_new(Z, rows_of(prof) == MAX_ROWS ? 5.0 / 6.0 : 7.0 / 8.0,
                            ebn0 < 0.0 ? 30.0 : ebn0, longint'(seed));
    line.chan = chan;
    line.noiseless = 0;
    tb_synd_init(Z);
    sb = new();
    source.sb = sb;
    sink.sb = sb;
    line.sb = sb;
    source.seed_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
  endtask

  // Loads a profile into a slot of the design and of both models
  task automatic load_slot(int slot, int id);
    apb.load_legal(slot, id);
    slot_id[slot] = id;
    if (tx_model >= 0) scw_dpi_tx_set_slot(tx_model, slot, id, 1);
    scw_dpi_rx_set_slot(rx_model, slot, id, 1);
    if (line.gen >= 0) scw_dpi_tx_set_slot(line.gen, slot, id, 1);
    tb_synd_set_slot(slot, id);
  endtask

  function automatic int rows_of(int id);
    return scw_dpi_prof_rows(id);
  endfunction

  function automatic int slots_of(int id);
    return tb_frame_slots(rows_of(id), Z);
  endfunction

  function automatic int memory_of(int id);
    return scw_dpi_prof_memory(id);
  endfunction

  // Shortest TX chain that an arm may end, by the memory of the chain's slot
  function automatic int chain_limit(int slot);
    if (slot_id[slot] < 0) return MIN_CHAIN_FRAMES_M2;
    return memory_of(slot_id[slot]) == MAX_MEMORY ? MIN_CHAIN_FRAMES_M3 : MIN_CHAIN_FRAMES_M2;
  endfunction

  // Client load in parts per million of the frame's block slots
  task automatic source_load(int unsigned ppm, int id);
    source.rate_num = ppm * slots_of(id);
    source.rate_den = 72_000_000;
  endtask

  // ==========================================================================
  // End-of-test checks
  // ==========================================================================
  task automatic check_tx_figures();
    longint checked, bad, fails, aw;
    checked = tb_synd_count(1);
    bad = tb_synd_count(3);
    fails = tb_synd_count(2);
    aw = tb_synd_count(4);
    $display("tx: %0d words, %0d blocks taken, %0d frames, %0d positions checked", tx_words,
             tx_taken, tb_synd_count(0), checked);
    $display("tx: %0d positions fail %0d checks, %0d AW errors, %0d words differ from the model",
             bad, fails, aw, tx_mismatch);
    if (tx_mismatch != 0) fail("tx: line words differ from the model");
    if (bad != 0) fail("tx: transmitted positions fail their checks");
    if (aw != 0) fail("tx: alignment word does not match the frame slot");
    if (tb_synd_count(6) != 0)
      fail($sformatf("tx: %0d ones in termination information bits", tb_synd_count(6)));
  endtask

  task automatic check_tx_ran(longint min_frames);
    if (tb_synd_count(0) < min_frames)
      fail($sformatf("tx: only %0d frames sent, %0d wanted", tb_synd_count(0), min_frames));
  endtask

  task automatic check_rx_figures(int unsigned min_delivered);
    match_blocks();
    $display("rx: %0d blocks matched, %0d differ, at risk %0d matched and %0d dropped", rx_matched,
             rx_mismatch, rx_risk_matched, rx_risk_skipped);
    $display("rx: %0d design blocks and %0d model blocks left unmatched", dut_q.size(),
             model_q.size());
    if (rx_mismatch != 0) fail("rx: delivered blocks differ from the model");
    if (dut_q.size() != 0) fail("rx: design delivered blocks that the model did not");
    foreach (model_q[i]) begin
      if (!model_q[i].at_risk) begin
        fail("rx: model delivered blocks that the design did not");
        break;
      end
    end
    if (rx_matched < min_delivered)
      fail($sformatf("rx: only %0d blocks delivered, %0d wanted", rx_matched, min_delivered));
  endtask

  // Before the first delivery only the frames up to the priming frame of the
  // first lock may be lost.
  task automatic check_scoreboard(int prof = 0);
    sb.report();
    if (sb.startup_lost > (LOCK_HITS + 1) * tb_frame_slots(scw_dpi_prof_rows(prof), Z))
      fail($sformatf("sb: %0d blocks lost before the first delivery", sb.startup_lost));
    if (sb.errors != 0) fail("sb: ordering, loss or corruption");
    if (sink.x_errors != 0) fail("sink: unknown values with a delivered block");
    if (rule_errors != 0) fail("rules: port rules broken in reset or while off");
  endtask

  // Every counter word and histogram bin read after a snapshot against the
  // model's value for that snapshot
  task automatic check_snapshot_reads();
    while (snap_reads.size() > 0) begin
      snap_read_t entry;
      longint     model_value;
      entry = snap_reads.pop_front();
      if (entry.hist) model_value = scw_dpi_rx_snap_hist(entry.model, entry.snap, entry.word);
      else model_value = scw_dpi_rx_snap_counter(entry.model, entry.snap, entry.word);
      snap_compared++;
      if (entry.value !== 32'(model_value)) begin
        snap_differ++;
        fail($sformatf(
             "cnt: cycle %0d snapshot %0d %s %0d reads %0d, model %0d",
             entry.cycle,
             entry.snap,
             entry.hist ? "bin" : "word",
             entry.word,
             entry.value,
             32'(model_value)
             ));
      end
    end
  endtask

  // Every receive error bit read from ERR against the model. A bit shows in
  // a read when its event was set at the end of a cycle before the setup
  // cycle, and at or after the access cycle of the last write of 1 to it.
  localparam logic [31:0] RX_ERROR_BITS = 32'((1 << ERR_RX_SLOT_INV) | (1 << ERR_UNANNOUNCED) |
                                            (1 << ERR_UNCORR) | (1 << ERR_LOCK_LOSS));

  task automatic check_err_reads();
    int unsigned differ = 0;
    foreach (err_reads[i]) begin
      logic [31:0] expected = '0;
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        longint from = -1;
        if (!RX_ERROR_BITS[bit_index]) continue;
        foreach (err_clears[j])
          if (err_clears[j].model == err_reads[i].model && err_clears[j].bits[bit_index] &&
              err_clears[j].access < err_reads[i].setup)
            from = longint'(err_clears[j].access);
        if (scw_dpi_rx_errors_between(err_reads[i].model, from,
                                      longint'(err_reads[i].setup) - 1) & (1 << bit_index))
          expected[bit_index] = 1'b1;
      end
      err_compared++;
      if ((err_reads[i].value & RX_ERROR_BITS) != expected) begin
        differ++;
        if (differ <= 4)
          fail($sformatf("err: read with setup cycle %0d has receive bits 0x%03h, model 0x%03h",
                         err_reads[i].setup, err_reads[i].value[9:0] & RX_ERROR_BITS[9:0],
                         expected[9:0]));
      end
    end
    if (err_reads.size() != 0)
      $display("err: %0d ERR reads compared, %0d differ", err_compared, differ);
    err_reads.delete();
    err_clears.delete();
  endtask

  // A frame that the aligner enters in lock after its source stopped (a TX
  // reset or TX_EN pulse) lies on the grid of the last source frame before
  // the stop and holds no source frame for the line to mark. It is accepted
  // only up to LOSS_MISSES frames on and only across a stop, so a closing
  // word off the grid, or on the grid of a running source, still fails. The
  // stop may fall on the frame's own word 0, the input word before its
  // closing word, when the last source frame was sent whole.
  function automatic bit after_source_stop(longint closing);
    for (int frames = 1; frames <= LOSS_MISSES; frames++) begin
      longint start = closing - longint'(frames * WORDS_PER_FRAME);
      if (!line_closing.exists(start)) continue;
      for (longint word = start; word < closing; word++)
        if (line_idle.exists(word)) return 1;
      return 0;
    end
    return 0;
  endfunction

  // Every delivery against the exit timing, and RX_IN_USE and RX_ARMED of every
  // STATUS read against the model under the same entry delay. The closing
  // word of a frame comes from the model's aligner, and must follow a word
  // that the line fed as bit 0 of a frame, except in a frame entered after
  // its source stopped, which is counted and still timed.
  task automatic check_status_reads();
    int unsigned differ = 0;
    int unsigned open_bits = 0;
    int unsigned timed = 0;
    int unsigned late = 0;
    int unsigned unframed = 0;
    int unsigned unplaced = 0;
    int unsigned unplaced_frames = 0;
    longint      last_unplaced = -1;
    longint      last_frame = -1;
    int          last_position = -1;
    int          rank = 0;

    // Deliveries
    foreach (delivered_log[i]) begin
      int     position;
      longint closing, expected;
      if (delivered_log[i].at_risk) continue;
      expected = exit_cycle(delivered_log[i].model, delivered_log[i].frame_number,
                            delivered_log[i].block, closing, position);
      if (expected < 0) begin
        unframed++;
        if (unframed <= 4)
          fail($sformatf("status: frame %0d of block %0d is not in the model's frame log",
                         delivered_log[i].frame_number, delivered_log[i].block));
        continue;
      end
      if (!line_closing.exists(closing)) begin
        if (!after_source_stop(closing)) begin
          unframed++;
          if (unframed <= 4)
            fail($sformatf(
                 "status: frame %0d of block %0d has no closing word after a line frame start",
                 delivered_log[i].frame_number, delivered_log[i].block));
          continue;
        end
        unplaced++;
        if (delivered_log[i].frame_number != last_unplaced) unplaced_frames++;
        last_unplaced = delivered_log[i].frame_number;
      end
      if (delivered_log[i].frame_number == last_frame && position == last_position) rank++;
      else rank = 0;
      last_frame = delivered_log[i].frame_number;
      last_position = position;
      expected += longint'(rank);
      if (longint'(delivered_log[i].cycle) != expected) begin
        late++;
        if (late <= 4)
          fail($sformatf(
               "status: block %0d of frame %0d leaves in cycle %0d, expected %0d from the closing word in cycle %0d",
               delivered_log[i].block,
               delivered_log[i].frame_number,
               delivered_log[i].cycle,
               expected,
               closing
               ));
      end
      timed++;
    end
    if (timed != 0 || unframed != 0)
      $display("status: %0d deliveries timed from window entry %0d cycles after the closing word, %0d off it, %0d untimed",
               timed, WINDOW_ENTRY_DELAY, late, unframed);
    if (unplaced != 0)
      $display("status: %0d deliveries from frames entered after their source stopped (%0d frames), not placed by the line",
               unplaced, unplaced_frames);

    // Reads
    foreach (status_reads[i]) begin
      int         defined, held, armed;
      logic [1:0] seen;
      if (longint'(status_reads[i].setup) > scw_dpi_rx_last_cycle(status_reads[i].model)) begin
        open_bits += 3;
        continue;
      end
      armed = scw_dpi_rx_armed(status_reads[i].model, longint'(status_reads[i].setup),
                               WINDOW_ENTRY_DELAY, defined);
      if (defined == 0) begin
        open_bits++;
      end else begin
        armed_compared++;
        if (status_reads[i].value[ST_RX_ARMED] !== armed[0]) begin
          differ++;
          if (differ <= 4)
            fail($sformatf("status: read with setup cycle %0d shows RX_ARMED %0d, model %0d",
                           status_reads[i].setup, status_reads[i].value[ST_RX_ARMED], armed[0]));
        end
      end
      held = scw_dpi_rx_in_use(status_reads[i].model, longint'(status_reads[i].setup),
                               WINDOW_ENTRY_DELAY, defined);
      seen = status_reads[i].value[ST_RX_IN_USE+:2];
      for (int slot = 0; slot < 2; slot++) begin
        if (!defined[slot]) begin
          open_bits++;
          continue;
        end
        status_compared++;
        if (seen[slot] !== held[slot]) begin
          differ++;
          if (differ <= 4)
            fail($sformatf("status: read with setup cycle %0d shows RX_IN_USE[%0d] %0d, model %0d",
                           status_reads[i].setup, slot, seen[slot], held[slot]));
        end
      end
    end
    if (status_reads.size() != 0)
      $display("status: %0d RX_IN_USE bits and %0d RX_ARMED bits compared, %0d differ, %0d left open",
               status_compared, armed_compared, differ, open_bits);
    status_reads.delete();
    delivered_log.delete();
  endtask

  task automatic check_counters();
    logic [31:0] data;
    longint unsigned hist_now[] = new[N_PROC + 1];
    apb.scw_status();
    if (HISTOGRAM != 0)
      for (int bin = 0; bin <= N_PROC; bin++) begin
        apb.read_ok(REG_HIST_BASE + 16'(4 * bin), data);
        hist_now[bin] = longint'(data);
      end
    match_blocks();
    $display("cnt: decoded bits %0d, corrected bits %0d, UNCORR_POS %0d, RX_BLOCKS %0d",
             apb.counter48(CNT_DEC_LO), apb.counter48(CNT_CORR_LO),
             apb.counters[CNT_UNCORR_POS], apb.counters[CNT_RX_BLOCKS]);
    check_snapshot_reads();
    $display("cnt: %0d snapshot words compared, %0d differ", snap_compared, snap_differ);
    if (HISTOGRAM != 0) check_updates_bound(apb.counters[CNT_UPDATES], hist_now);
  endtask

  // Every row block that the histogram counts adds 1 to N_PROC updates, so
  // UPDATES of one snapshot lies between the sum of its bins and N_PROC
  // times that sum.
  task automatic check_updates_bound(logic [31:0] updates, longint unsigned hist_bins[]);
    longint unsigned sum = 0;
    foreach (hist_bins[bin]) sum += hist_bins[bin];
    if (longint'(updates) < sum || longint'(updates) > sum * N_PROC)
      fail($sformatf("cnt: UPDATES %0d outside %0d to %0d for %0d histogram row blocks", updates,
                     sum, sum * N_PROC, sum));
    else $display("cnt: UPDATES %0d for %0d histogram row blocks", updates, sum);
  endtask

  // ==========================================================================
  // Early stopping
  // ==========================================================================
  // Stop points of the receive model, for the cover module and the log
  function automatic void note_stops();
    longint reads, updates;
    string  by_proc = "";
    int     total = 0;
    if (rx_model < 0) return;
    for (int proc = 0; proc < N_PROC; proc++) begin
      int count = scw_dpi_rx_stop_count(rx_model, proc);
      if (count > 0) coverage.sample_stop(proc);
      total += count;
      by_proc = {by_proc, $sformatf(" %0d", count)};
    end
    reads   = scw_dpi_rx_reads(rx_model);
    updates = scw_dpi_rx_updates(rx_model);
    $display("stop: %0d row-block reads, %0d updates, %0d stopped, by processor%s", reads,
             updates, total, by_proc);
  endfunction

  // The model of a fresh block or of a block after rst_n
  function automatic void renew_rx_model();
    note_stops();
    rx_model     = scw_dpi_rx_new(Z, N_PROC);
    stop_enabled = 0;
  endfunction

  // Processor 0 never stops a row block, a model that never saw EARLY_STOP
  // stops none, and a test that turned stopping on must have stopped some,
  // or it tested nothing of it.
  task automatic check_stops();
    int total = 0;
    if (rx_model < 0) return;
    if (scw_dpi_rx_stop_count(rx_model, 0) != 0) fail("stop: model stopped row blocks at processor 0");
    for (int proc = 0; proc < N_PROC; proc++) total += scw_dpi_rx_stop_count(rx_model, proc);
    if (!stop_enabled && total != 0)
      fail($sformatf("stop: %0d row blocks stopped with EARLY_STOP never set", total));
    if (stop_enabled && total == 0 && scw_dpi_rx_words(rx_model) > longint'(4 * WORDS_PER_FRAME))
      fail("stop: EARLY_STOP set and no row block stopped");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_tests.svh"
  `include "tb_feature_tests.svh"
  `include "tb_random_tests.svh"
  `include "tb_memory_tests.svh"
  `include "tb_regs_probe_tests.svh"
  `include "tb_review_tests.svh"
  `include "tb_probe_tests.svh"
  `include "tb_arm_tests.svh"
  `include "tb_stop_tests.svh"

  initial begin
    longint unsigned limit;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs_basic";
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("watchdog=%d", limit)) watchdog = limit;
    if ($test$plusargs("scan_en=1")) scan_en = 1'b1;
    if ($test$plusargs("gate_open=1")) apb.ctrl_keep = 32'(1 << CTRL_GATE_OPEN);
    $display("test %s seed %0d Z %0d N_PROC %0d TX_PATH %0d HISTOGRAM %0d", test_name, seed, Z,
             N_PROC, TX_PATH, HISTOGRAM);
    @(posedge clk);
    begin
      bit found;
      read_args();
      run_random_test(test_name, found);
      if (!found) run_memory_test(test_name, found);
      if (!found) run_regs_probe_test(test_name, found);
      if (!found) run_review_test(test_name, found);
      if (!found) run_probe_test(test_name, found);
      if (!found) run_arm_test(test_name, found);
      if (!found) run_stop_test(test_name, found);
      if (!found) run_feature_test(test_name, found);
      if (!found) run_test(test_name);
    end

    // Snapshot, status and error reads of the whole test
    if (rx_compare) match_blocks();
    note_stops();
    check_stops();
    check_snapshot_reads();
    check_err_reads();
    check_status_reads();

    // Monitor findings count in every test
    if (sb != null) sb.settle();
    if (tx_mismatch != 0 && errors == 0) fail("tx: line words differ from the model");
    if (rx_mismatch != 0 && errors == 0) fail("rx: delivered blocks differ from the model");
    if (rule_errors != 0 && errors == 0) fail("rules: port rules broken");
    if (sb != null && sb.errors != 0 && errors == 0) fail("sb: ordering, loss or corruption");
    if (errors == 0) $display("PASS %s at cycle %0d", test_name, cycle);
    else $display("FAIL %s with %0d errors at cycle %0d", test_name, errors, cycle);
    $finish;
  end

  final begin
    if (errors != 0) $display("test %s ended with %0d errors", test_name, errors);
  end

endmodule
