// ============================================================================
// tb_cover.sv : test plan cover points at the ports
// ============================================================================

module tb_cover
  import scw_pkg::*;
  import scw_regmap_pkg::*;
  import tb_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic         [  ADDR_W-1:0] paddr,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic         [  DATA_W-1:0] pwdata,
    input logic         [         3:0] pstrb,
    input logic         [  DATA_W-1:0] prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        s_axis_tready,
    input logic         [WORD_BITS-1:0] tx_data,
    input logic                        tx_valid,
    input logic                        scan_en,
    input int unsigned                 line_offset,
    input int unsigned                 line_bursts,
    input int                          line_burst_kind,
    input int                          line_burst_words
);

  localparam int RESET_RST_N = 0;
  localparam int RESET_TX = 1;
  localparam int RESET_RX = 2;

  localparam int TX_IDLE = 0;
  localparam int TX_MID_FRAME = 1;
  localparam int TX_PENDING = 2;

  localparam int RX_HUNT = 0;
  localparam int RX_LOCKED = 1;
  localparam int RX_MID_SWITCH = 2;

  localparam int FIFO_EMPTY = 0;
  localparam int FIFO_FULL = 1;

  localparam int GATE_BY_CTRL = 0;
  localparam int GATE_BY_SCAN = 1;

  localparam int PAIR_ENDED = 0;
  localparam int PAIR_REARMED = 1;

  // Status reads older than this many cycles do not name a reset's state
  localparam int STATUS_AGE_MAX = 16;

  // ==========================================================================
  // Cover groups
  // ==========================================================================
  covergroup cg_lead with function sample (int lead_arg);
    lead_cp: coverpoint lead_arg {bins lead[] = {[MIN_LEAD : MAX_LEAD]};}
  endgroup

  covergroup cg_tx_reset with function sample (int kind_arg, int state_arg);
    kind_cp: coverpoint kind_arg {bins rst_n = {RESET_RST_N}; bins tx_srst = {RESET_TX};}
    state_cp: coverpoint state_arg {
      bins idle = {TX_IDLE};
      bins mid_frame = {TX_MID_FRAME};
      bins pending = {TX_PENDING};
    }
    kind_x_state: cross kind_cp, state_cp;
  endgroup

  covergroup cg_rx_reset with function sample (int kind_arg, int state_arg);
    kind_cp: coverpoint kind_arg {bins rst_n = {RESET_RST_N}; bins rx_srst = {RESET_RX};}
    state_cp: coverpoint state_arg {
      bins hunt = {RX_HUNT};
      bins locked = {RX_LOCKED};
      bins mid_switch = {RX_MID_SWITCH};
    }
    kind_x_state: cross kind_cp, state_cp;
  endgroup

  covergroup cg_error with function sample (int bit_arg);
    error_cp: coverpoint bit_arg {bins error[] = {[0 : NUM_ERR - 1]};}
  endgroup

  covergroup cg_align with function sample (int offset_arg);
    offset_cp: coverpoint offset_arg {
      bins zero = {0};
      bins within_word = {[1 : WORD_BITS - AW_BITS]};
      bins straddle = {[WORD_BITS - AW_BITS + 1 : WORD_BITS - 1]};
    }
  endgroup

  covergroup cg_iters with function sample (int iters_arg);
    iters_cp: coverpoint iters_arg {bins iters[] = {[1 : N_PROC]};}
  endgroup

  covergroup cg_profile with function sample (int rows_arg);
    rows_cp: coverpoint rows_arg {bins rate_5_6 = {4}; bins rate_7_8 = {3};}
  endgroup

  covergroup cg_memory with function sample (int rows_arg, int memory_arg);
    rows_cp: coverpoint rows_arg {bins rate_5_6 = {4}; bins rate_7_8 = {3};}
    memory_cp: coverpoint memory_arg {bins memory_2 = {2}; bins memory_3 = {3};}
    rows_x_memory: cross rows_cp, memory_cp;
  endgroup

  // Memory of the old chain in tens and of the new chain in units. The two
  // paths have groups and bins of their own, because the coverage report
  // merges bins by name.
  covergroup cg_tx_switch with function sample (int direction_arg);
    tx_direction_cp: coverpoint direction_arg {
      bins tx_m2_to_m2 = {22};
      bins tx_m2_to_m3 = {23};
      bins tx_m3_to_m2 = {32};
      bins tx_m3_to_m3 = {33};
    }
  endgroup

  covergroup cg_rx_switch with function sample (int direction_arg);
    rx_direction_cp: coverpoint direction_arg {
      bins rx_m2_to_m2 = {22};
      bins rx_m2_to_m3 = {23};
      bins rx_m3_to_m2 = {32};
      bins rx_m3_to_m3 = {33};
    }
  endgroup

  covergroup cg_fifo with function sample (int fill_arg);
    fill_cp: coverpoint fill_arg {bins empty = {FIFO_EMPTY}; bins full = {FIFO_FULL};}
  endgroup

  covergroup cg_burst with function sample (int kind_arg);
    kind_cp: coverpoint kind_arg {
      bins zero = {BURST_ZERO};
      bins noise = {BURST_NOISE};
      bins gap = {BURST_GAP};
    }
  endgroup

  covergroup cg_zero_burst with function sample (int words_arg);
    words_cp: coverpoint words_arg {
      bins one_position = {NUM_PHASES};
      bins positions = {[NUM_PHASES + 1 : WORDS_PER_FRAME - 1]};
      bins whole_frame = {[WORDS_PER_FRAME : 1 << 20]};
    }
  endgroup

  covergroup cg_chain_end with function sample (int slot_arg);
    slot_cp: coverpoint slot_arg {bins into_slot0 = {0}; bins into_slot1 = {1};}
  endgroup

  // Processor 0 never stops a row block, so it has no bin. The simulator
  // names array bins by index, so bin stop[k] stands for processor k + 1.
  covergroup cg_stop with function sample (int proc_arg);
    proc_cp: coverpoint proc_arg {bins stop[] = {[1 : N_PROC - 1]};}
  endgroup

  covergroup cg_stop_change with function sample (int enable_arg);
    enable_cp: coverpoint enable_arg {bins turned_off = {0}; bins turned_on = {1};}
  endgroup

  covergroup cg_gate_forced with function sample (int source_arg);
    source_cp: coverpoint source_arg {
      bins gate_open = {GATE_BY_CTRL};
      bins scan_en = {GATE_BY_SCAN};
    }
  endgroup

  // An arm that ended at its target frame in lock, and a later arm of the
  // same slot whose target has the same frame index
  covergroup cg_pair with function sample (int event_arg);
    pair_cp: coverpoint event_arg {
      bins pair_ended = {PAIR_ENDED};
      bins pair_rearmed = {PAIR_REARMED};
    }
  endgroup

  cg_lead       lead_cover = new();
  cg_tx_reset   tx_reset_cover = new();
  cg_rx_reset   rx_reset_cover = new();
  cg_error      error_cover = new();
  cg_align      align_cover = new();
  cg_iters      iters_cover = new();
  cg_profile    profile_cover = new();
  cg_fifo       fifo_cover = new();
  cg_burst      burst_cover = new();
  cg_zero_burst zero_burst_cover = new();
  cg_chain_end  chain_end_cover = new();
  cg_memory     memory_cover = new();
  cg_tx_switch  tx_switch_cover = new();
  cg_rx_switch  rx_switch_cover = new();
  cg_stop       stop_cover = new();
  cg_stop_change stop_change_cover = new();
  cg_gate_forced gate_forced_cover = new();
  cg_pair       pair_cover = new();

  // Called by the testbench for every processor at which the receive model
  // stopped a row block
  function automatic void sample_stop(int proc);
    stop_cover.sample(proc);
  endfunction

  // Clock edges of the run, written with the bins into the same coverage
  // file. The coverage report holds every bin count of the file to it.
  run_cycles: cover property (@(posedge clk) 1'b1);

  // ==========================================================================
  // Register view from the APB port
  // ==========================================================================
  logic            [DATA_W-1:0] ctrl = '0;
  logic            [DATA_W-1:0] dec = 32'((DEC_OFFSET_RESET << DEC_OFFSET_LSB) | N_PROC);
  bit                           gate_forced_q[2] = '{1'b0, 1'b0};
  int                           rows                                             [2] = '{0, 0};
  int                           memory                                           [2] = '{2, 2};
  int                           last_tx_slot = -1;
  logic            [DATA_W-1:0] status = '0;
  logic            [DATA_W-1:0] status_before = '0;
  longint unsigned              status_age = 1 << 30;
  bit                           status_valid = 0;
  bit                           rst_n_q = 0;
  longint unsigned              tx_on_cycles = 0;
  bit                           tready_q = 0;
  int unsigned                  bursts_seen = 0;

  // Switch pairs as frame numbers on the grid of the first TX frame. A
  // restart on the same grid keeps the numbers, so that the receiver's frame
  // index, which runs on in lock, stays their value modulo 16.
  longint unsigned              edges = 0;
  longint unsigned              grid_origin = 0;
  bit                           grid_known = 0;
  int                           announced_slot = -1;
  longint                       announced_frame = -1;
  int                           armed_slot = -1;
  longint                       armed_frame = -1;
  int                           ended_slot = -1;
  longint                       ended_frame = -1;

  function automatic void forget_pairs();
    armed_slot = -1;
    ended_slot = -1;
  endfunction

  // PRBS31 bits of the first frame word, for the overhead fields
  bit              [WORD_BITS-1:0] prbs_word;
  initial begin
    logic [30:0] state;
    state = PRBS_SEED;
    for (int n = 0; n < WORD_BITS; n++) begin
      prbs_word[n] = state[30] ^ state[27];
      state = {state[29:0], prbs_word[n]};
    end
  end

  function automatic int tx_state_of(logic [DATA_W-1:0] value);
    if (!value[ST_TX_RUN]) return TX_IDLE;
    if (value[ST_TX_PENDING]) return TX_PENDING;
    return TX_MID_FRAME;
  endfunction

  function automatic int rx_state_of(logic [DATA_W-1:0] value);
    if (!value[ST_RX_LOCK]) return RX_HUNT;
    if (value[ST_RX_ARMED]) return RX_MID_SWITCH;
    return RX_LOCKED;
  endfunction

  function automatic int frame_slots(int rows_value);
    return tb_frame_slots(rows_value, Z);
  endfunction

  // ==========================================================================
  // Sampling
  // ==========================================================================
  int tx_word = 0;

  always @(posedge clk) begin
    bit done;
    bit recent;
    done   = rst_n && psel && penable && pready === 1'b1;
    recent = status_valid && status_age <= STATUS_AGE_MAX;
    if (status_age < (1 << 30)) status_age++;
    edges++;

    // Whole-block reset
    if (rst_n_q && !rst_n) begin
      if (recent) begin
        tx_reset_cover.sample(RESET_RST_N, ctrl[CTRL_TX_EN] ? tx_state_of(status) : TX_IDLE);
        if (ctrl[CTRL_RX_EN]) rx_reset_cover.sample(RESET_RST_N, rx_state_of(status));
      end
      ctrl         = '0;
      dec          = 32'((DEC_OFFSET_RESET << DEC_OFFSET_LSB) | N_PROC);
      rows         = '{0, 0};
      memory       = '{MIN_MEMORY, MIN_MEMORY};
      last_tx_slot = -1;
      status_valid = 0;
      grid_known   = 0;
      announced_slot = -1;
      forget_pairs();
    end
    rst_n_q = rst_n;

    // Accepted writes
    if (done && pwrite && !pslverr) begin
      case (paddr)
        REG_CTRL: begin
          logic [DATA_W-1:0] next;
          next = ctrl;
          for (int b = 0; b < 4; b++) if (pstrb[b]) next[8*b+:8] = pwdata[8*b+:8];
          if (next[CTRL_TX_SRST] && !ctrl[CTRL_TX_SRST] && recent)
            tx_reset_cover.sample(RESET_TX, ctrl[CTRL_TX_EN] ? tx_state_of(status) : TX_IDLE);
          if (next[CTRL_RX_SRST] && !ctrl[CTRL_RX_SRST] && recent && ctrl[CTRL_RX_EN])
            rx_reset_cover.sample(RESET_RX, rx_state_of(status));
          if (next[CTRL_RX_SRST] && !ctrl[CTRL_RX_SRST]) forget_pairs();
          ctrl = next;
        end
        REG_DEC: begin
          logic [DATA_W-1:0] next;
          next = dec;
          for (int b = 0; b < 4; b++) if (pstrb[b]) next[8*b+:8] = pwdata[8*b+:8];
          if (pstrb[0] && ctrl[CTRL_RX_EN] && !ctrl[CTRL_RX_SRST])
            iters_cover.sample(int'(pwdata[DEC_ITERS_LSB+:ITER_W]));
          if (next[DEC_EARLY_STOP] != dec[DEC_EARLY_STOP] && recent && status[ST_RX_LOCK] &&
              status[ST_RX_RUN] && ctrl[CTRL_RX_EN] && !ctrl[CTRL_RX_SRST])
            stop_change_cover.sample(int'(next[DEC_EARLY_STOP]));
          dec = next;
        end
        REG_ARM: begin
          if (pstrb[1:0] == 2'b11) lead_cover.sample(int'(pwdata[ARM_LEAD_LSB+:4]));
        end
        REG_SLOT_BASE + SLOT_ROWS: if (pstrb[0]) rows[0] = int'(pwdata[2:0]);
        REG_SLOT_BASE + REG_SLOT_STRIDE + SLOT_ROWS: if (pstrb[0]) rows[1] = int'(pwdata[2:0]);
        REG_SLOT_BASE + SLOT_MEMORY: if (pstrb[0]) memory[0] = int'(pwdata[MEM_W-1:0]);
        REG_SLOT_BASE + REG_SLOT_STRIDE + SLOT_MEMORY:
        if (pstrb[0]) memory[1] = int'(pwdata[MEM_W-1:0]);
        default: ;
      endcase
    end

    // Reads of STATUS and ERR
    if (done && !pwrite && !pslverr) begin
      if (paddr == REG_STATUS) begin
        status_before = status;
        status = prdata;
        if (status_valid && !status_before[ST_RX_LOCK] && status[ST_RX_LOCK])
          align_cover.sample(int'(line_offset));
        if (status_valid && status_before[ST_RX_LOCK] && status[ST_RX_LOCK] &&
            status_before[ST_RX_SLOT] != status[ST_RX_SLOT]) begin
          chain_end_cover.sample(int'(status[ST_RX_SLOT]));
          rx_switch_cover.sample(10 * memory[status_before[ST_RX_SLOT]] +
                                 memory[status[ST_RX_SLOT]]);
        end
        if (status[ST_RX_RUN] && rows[status[ST_RX_SLOT]] != 0)
          memory_cover.sample(rows[status[ST_RX_SLOT]], memory[status[ST_RX_SLOT]]);

        // Arms rise with the pair last announced on tx_data
        if (status_valid && status_before[ST_RX_LOCK] && status[ST_RX_LOCK]) begin
          if (!status_before[ST_RX_ARMED] && status[ST_RX_ARMED] && announced_slot >= 0) begin
            armed_slot  = announced_slot;
            armed_frame = announced_frame;
            if (armed_slot == ended_slot && armed_frame != ended_frame &&
                (armed_frame - ended_frame) % (1 << FRAME_IDX_W) == 0)
              pair_cover.sample(PAIR_REARMED);
          end
          if (status_before[ST_RX_ARMED] && !status[ST_RX_ARMED] && armed_slot >= 0) begin
            ended_slot  = armed_slot;
            ended_frame = armed_frame;
            armed_slot  = -1;
            pair_cover.sample(PAIR_ENDED);
          end
        end
        if (!status[ST_RX_LOCK]) forget_pairs();
        status_valid = 1;
        status_age   = 0;
      end
      if (paddr == REG_ERR) begin
        for (int b = 0; b < NUM_ERR; b++) if (prdata[b]) error_cover.sample(b);
      end
    end

    // Gates forced open while the receive path runs
    begin
      bit rx_on;
      bit forced[2];
      rx_on = rst_n && ctrl[CTRL_RX_EN] && !ctrl[CTRL_RX_SRST];
      forced[GATE_BY_CTRL] = rx_on && ctrl[CTRL_GATE_OPEN];
      forced[GATE_BY_SCAN] = rx_on && scan_en === 1'b1;
      for (int source = 0; source < 2; source++) begin
        if (forced[source] && !gate_forced_q[source]) gate_forced_cover.sample(source);
        gate_forced_q[source] = forced[source];
      end
    end

    // Client FIFO full: no room while the path runs
    if (rst_n && ctrl[CTRL_TX_EN] && !ctrl[CTRL_TX_SRST]) tx_on_cycles++;
    else tx_on_cycles = 0;
    if (tx_on_cycles > 2 && tready_q && !s_axis_tready) fifo_cover.sample(FIFO_FULL);
    tready_q = s_axis_tready;

    // Frames on tx_data. A frame that is not a chain's last and carries
    // fewer blocks than its slots has taken every block, so the FIFO is
    // empty after its frame start.
    if (!rst_n || !tx_valid) begin
      tx_word = 0;
      if (!rst_n || ctrl[CTRL_TX_SRST] || !ctrl[CTRL_TX_EN]) last_tx_slot = -1;
    end else begin
      if (tx_word == 0) begin
        logic [WORD_BITS-1:0] plain;
        int                   slot;
        int                   blocks;
        plain  = tx_data ^ prbs_word;
        slot   = int'(plain[OH_SLOT_BIT]);
        if (!grid_known || (edges - grid_origin) % WORDS_PER_FRAME != 0) begin
          grid_origin    = edges;
          grid_known     = 1;
          announced_slot = -1;
          forget_pairs();
        end
        if (plain[OH_ANN_VALID_BIT]) begin
          announced_slot  = int'(plain[OH_ANN_SLOT_BIT]);
          announced_frame = longint'((edges - grid_origin) / WORDS_PER_FRAME) +
              longint'(plain[OH_COUNT_LSB+:OH_COUNT_W]);
        end
        blocks = 0;
        for (int b = 0; b < MAX_BLOCKS; b++) if (plain[OH_MAP_LSB+b]) blocks++;
        if (rows[slot] != 0) begin
          profile_cover.sample(rows[slot]);
          memory_cover.sample(rows[slot], memory[slot]);
          if (last_tx_slot >= 0 && last_tx_slot != slot)
            tx_switch_cover.sample(10 * memory[last_tx_slot] + memory[slot]);
          last_tx_slot = slot;
          if (!plain[OH_LAST_BIT] && blocks < frame_slots(rows[slot]))
            fifo_cover.sample(FIFO_EMPTY);
        end
      end
      tx_word = (tx_word + 1) % WORDS_PER_FRAME;
    end

    // Line bursts started by the testbench
    if (line_bursts != bursts_seen) begin
      bursts_seen = line_bursts;
      burst_cover.sample(line_burst_kind);
      if (line_burst_kind == BURST_ZERO) zero_burst_cover.sample(line_burst_words);
    end
  end

  // ==========================================================================
  // Groups at the end of the run
  // ==========================================================================
  // Every group is read here as well as where it is sampled. A group whose
  // sample calls a build removes as dead code (the TX groups of the
  // receive-only build) was otherwise made a local of the start-up code and
  // freed there, and the coverage file took its bins from freed memory.
  final begin
    if (lead_cover == null || tx_reset_cover == null || rx_reset_cover == null ||
        error_cover == null || align_cover == null || iters_cover == null ||
        profile_cover == null || fifo_cover == null || burst_cover == null ||
        zero_burst_cover == null || chain_end_cover == null || memory_cover == null ||
        tx_switch_cover == null || rx_switch_cover == null || stop_cover == null ||
        stop_change_cover == null || gate_forced_cover == null || pair_cover == null)
      $error("cover: a cover group was never made");
  end

endmodule
