// ============================================================================
// scw_regs.sv : APB4 register file and profile slots
// ============================================================================

module scw_regs
  import scw_pkg::*;
  import scw_regmap_pkg::*;
#(
    parameter bit TX_PATH   = 1,
    parameter bit HISTOGRAM = 1
) (
    input  logic                clk,
    input  logic                rst,
           scw_apb_if.completer apb,
           scw_cfg_if.regs      cfg,
           scw_txctl_if.regs    txctl,
           scw_rxctl_if.regs    rxctl,
           scw_statrd_if.regs   snap,
    output logic                irq
);

  localparam int NUM_ENTRIES = NUM_MATS * MAX_ROWS * NUM_COLS;
  localparam int ENTRY_IDX_W = $clog2(NUM_ENTRIES);
  localparam int ENTRY_FIRST_WORD = int'(SLOT_ENTRY_BASE) / 4;
  localparam int CNT_FIRST_WORD = int'(REG_CNT_BASE) / 4;
  localparam int CNT_IDX_W = $clog2(NUM_CNT_WORDS);
  localparam int HIST_IDX_W = $clog2(HIST_BINS);

  localparam logic [5:0] HIST_LAST_WORD = 6'(N_PROC);
  localparam logic [ADDR_W-1:0] SLOT0_BASE = REG_SLOT_BASE;
  localparam logic [ADDR_W-1:0] SLOT1_BASE = REG_SLOT_BASE + REG_SLOT_STRIDE;
  localparam logic [4:0] CNT_FIRST = 5'(CNT_FIRST_WORD);
  localparam logic [4:0] CNT_END = 5'(CNT_FIRST_WORD + NUM_CNT_WORDS);
  localparam logic [9:0] ENTRY_FIRST = 10'(ENTRY_FIRST_WORD);
  localparam logic [9:0] ENTRY_END = 10'(ENTRY_FIRST_WORD + NUM_ENTRIES);
  localparam logic [ITER_W-1:0] ITERS_MAX = ITER_W'(N_PROC);
  localparam logic [OH_COUNT_W-1:0] LEAD_MIN = OH_COUNT_W'(MIN_LEAD);
  localparam logic [8:0] CHAIN_MIN_M2 = 9'(MIN_CHAIN_FRAMES_M2);
  localparam logic [8:0] CHAIN_MIN_M3 = 9'(MIN_CHAIN_FRAMES_M3);
  localparam logic [MEM_W-1:0] MEMORY_RESET = MEM_W'(MIN_MEMORY);
  localparam logic [MEM_W-1:0] MEMORY_LONG = MEM_W'(MAX_MEMORY);

  localparam logic [DATA_W-1:0] CTRL_BITS = 32'h0000_0137;
  localparam logic [DATA_W-1:0] DEC_BITS = 32'h0000_130F;
  localparam logic [DATA_W-1:0] BUILD_VALUE = {18'd0, HISTOGRAM, TX_PATH, 4'(N_PROC), 8'(Z)};

  typedef enum logic [3:0] {
    REGION_NONE,
    REGION_CTRL,
    REGION_CNT,
    REGION_HIST,
    REGION_SLOT
  } region_e;

  // ==========================================================================
  // Address decode, setup phase
  // ==========================================================================
  // Address, data and strobes are stable from the setup phase, so a transfer
  // is decided there and the access phase works from registers only. Slot
  // writes and loads clear the valid bit in the setup phase, so that a
  // receive claim in the access phase already finds the slot invalid.
  logic                   pready_int;
  logic                   setup;
  logic [     ADDR_W-1:0] addr;
  logic [            4:0] low_word;
  logic [            5:0] hist_word;
  logic [            9:0] slot_word;
  logic                   aligned;
  logic                   in_low;
  logic                   in_hist;
  logic                   in_slot;
  logic                   addr_slot;
  logic [ENTRY_IDX_W-1:0] entry_idx;
  logic [  CNT_IDX_W-1:0] cnt_idx;
  logic [ HIST_IDX_W-1:0] hist_idx;

  assign pready_int = !rst;
  assign setup = apb.psel && !apb.penable && pready_int;
  assign addr = apb.paddr;
  assign aligned = addr[1:0] == 2'b00;
  assign low_word = addr[6:2];
  assign hist_word = addr[7:2];
  assign slot_word = addr[11:2];
  assign in_low = aligned && addr[15:7] == '0;
  assign in_hist = aligned && HISTOGRAM && addr[15:8] == REG_HIST_BASE[15:8]
                   && hist_word <= HIST_LAST_WORD;
  assign in_slot = aligned
                   && (addr[15:12] == SLOT0_BASE[15:12] || addr[15:12] == SLOT1_BASE[15:12]);
  assign addr_slot = addr[15:12] == SLOT1_BASE[15:12];
  assign entry_idx = ENTRY_IDX_W'(slot_word - ENTRY_FIRST);
  assign cnt_idx = CNT_IDX_W'(low_word - CNT_FIRST);
  assign hist_idx = HIST_IDX_W'(hist_word);

  // Register kinds
  logic is_id;
  logic is_build;
  logic is_ctrl;
  logic is_dec;
  logic is_status;
  logic is_err;
  logic is_irq_en;
  logic is_prof_cmd;
  logic is_prof_status;
  logic is_arm;
  logic is_snap;
  logic is_cnt;
  logic is_hist;
  logic is_rows;
  logic is_memory;
  logic is_entry;

  assign is_id          = in_low && low_word == 5'(REG_ID >> 2);
  assign is_build       = in_low && low_word == 5'(REG_BUILD >> 2);
  assign is_ctrl        = in_low && low_word == 5'(REG_CTRL >> 2);
  assign is_dec         = in_low && low_word == 5'(REG_DEC >> 2);
  assign is_status      = in_low && low_word == 5'(REG_STATUS >> 2);
  assign is_err         = in_low && low_word == 5'(REG_ERR >> 2);
  assign is_irq_en      = in_low && low_word == 5'(REG_IRQ_EN >> 2);
  assign is_prof_cmd    = in_low && low_word == 5'(REG_PROF_CMD >> 2);
  assign is_prof_status = in_low && low_word == 5'(REG_PROF_STATUS >> 2);
  assign is_arm         = in_low && low_word == 5'(REG_ARM >> 2);
  assign is_snap        = in_low && low_word == 5'(REG_SNAP >> 2);
  assign is_cnt         = in_low && low_word >= CNT_FIRST && low_word < CNT_END;
  assign is_hist        = in_hist;
  assign is_rows        = in_slot && slot_word == 10'(SLOT_ROWS >> 2);
  assign is_memory      = in_slot && slot_word == 10'(SLOT_MEMORY >> 2);
  assign is_entry       = in_slot && slot_word >= ENTRY_FIRST && slot_word < ENTRY_END;

  // ==========================================================================
  // Register state
  // ==========================================================================
  logic   [ DATA_W-1:0]                  ctrl_q;
  logic   [ DATA_W-1:0]                  dec_q;
  logic   [NUM_ERR-1:0]                  err_q;
  logic   [NUM_ERR-1:0]                  irq_en_q;
  logic   [        1:0]                  slot_valid_q;
  logic   [        1:0][            3:0] cause_q;
  logic   [        1:0][            2:0] slot_rows_q;
  logic   [        1:0][      MEM_W-1:0] slot_memory_q;
  entry_t [        1:0][NUM_ENTRIES-1:0] slot_entry_q;

  logic                                  load_busy;
  logic                                  load_done;
  logic                                  load_done_slot;
  logic   [        3:0]                  load_cause;

  // ==========================================================================
  // Read words, setup phase
  // ==========================================================================
  logic   [ DATA_W-1:0]                  status_word;
  logic   [ DATA_W-1:0]                  prof_status_word;
  logic   [ DATA_W-1:0]                  ctrl_word;
  logic   [ DATA_W-1:0]                  slot_word_data;
  entry_t                                entry_read;
  logic   [        1:0]                  rx_busy;

  // A claim or a voted arm makes its slot in use from its own cycle, before
  // the window control reports it, so both are merged in here.
  assign rx_busy = rxctl.in_use | rxctl.claim | rxctl.arm_pending;

  always_comb begin
    status_word                           = '0;
    status_word[ST_TX_RUN]                = TX_PATH && txctl.running;
    status_word[ST_TX_SLOT]               = TX_PATH && txctl.active_slot;
    status_word[ST_TX_PENDING]            = TX_PATH && txctl.pending;
    status_word[ST_RX_LOCK]               = rxctl.lock;
    status_word[ST_RX_SLOT]               = rxctl.rx_slot;
    status_word[ST_RX_RUN]                = rxctl.running;
    status_word[ST_RX_ARMED]              = rxctl.armed || rxctl.arm_pending != '0;
    status_word[ST_SLOT_VALID+:2]         = slot_valid_q;
    status_word[ST_TX_IN_USE+:2]          = TX_PATH ? txctl.in_use : 2'b00;
    status_word[ST_RX_IN_USE+:2]          = rx_busy;
    status_word[ST_COUNTDOWN+:OH_COUNT_W] = TX_PATH ? txctl.countdown : '0;
    status_word[ST_CHAIN_FRAMES+:8]       = TX_PATH ? txctl.chain_frames : 8'd0;
  end

  always_comb begin
    prof_status_word                = '0;
    prof_status_word[PST_VALID+:2]  = slot_valid_q;
    prof_status_word[PST_BUSY]      = load_busy;
    prof_status_word[PST_CAUSE0+:4] = cause_q[0];
    prof_status_word[PST_CAUSE1+:4] = cause_q[1];
  end

  always_comb begin
    ctrl_word = '0;
    if (is_id) ctrl_word = ID_VALUE;
    if (is_build) ctrl_word = BUILD_VALUE;
    if (is_ctrl) ctrl_word = ctrl_q;
    if (is_dec) ctrl_word = dec_q;
    if (is_status) ctrl_word = status_word;
    if (is_err) ctrl_word = DATA_W'(err_q);
    if (is_irq_en) ctrl_word = DATA_W'(irq_en_q);
    if (is_prof_status) ctrl_word = prof_status_word;
  end

  // Selects compare every index, so no read can pass the end of an array.
  logic [DATA_W-1:0] cnt_read;
  logic [DATA_W-1:0] hist_read;

  always_comb begin
    entry_read = '0;
    cnt_read   = '0;
    hist_read  = '0;
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      if (entry_idx == ENTRY_IDX_W'(unsigned'(k))) entry_read = slot_entry_q[addr_slot][k];
    end
    for (int k = 0; k < NUM_CNT_WORDS; k++) begin
      if (cnt_idx == CNT_IDX_W'(unsigned'(k))) cnt_read = snap.cnt[k];
    end
    for (int k = 0; k < HIST_BINS; k++) begin
      if (HISTOGRAM && hist_idx == HIST_IDX_W'(unsigned'(k))) hist_read = snap.hist[k];
    end
  end

  always_comb begin
    slot_word_data = '0;
    if (is_rows) begin
      slot_word_data[2:0] = slot_rows_q[addr_slot];
    end else if (is_memory) begin
      slot_word_data[MEM_W-1:0] = slot_memory_q[addr_slot];
    end else begin
      slot_word_data[SHIFT_W-1:0] = entry_read.shift;
      slot_word_data[ENTRY_NZ]    = entry_read.nz;
    end
  end

  // ==========================================================================
  // Setup-phase registers
  // ==========================================================================
  region_e              region_q;
  logic    [DATA_W-1:0] ctrl_data_q;
  logic    [DATA_W-1:0] cnt_data_q;
  logic    [DATA_W-1:0] hist_data_q;
  logic    [DATA_W-1:0] slot_data_q;
  logic                 pslverr_q;

  always_ff @(posedge clk) begin
    if (setup) begin
      ctrl_data_q <= ctrl_word;
      cnt_data_q  <= cnt_read;
      hist_data_q <= hist_read;
      slot_data_q <= slot_word_data;
    end
  end

  // A transfer whose setup phase falls in reset reads zero without an error.
  always_ff @(posedge clk) begin
    if (rst) begin
      region_q <= REGION_NONE;
    end else if (setup) begin
      if (is_cnt) region_q <= REGION_CNT;
      else if (is_hist) region_q <= REGION_HIST;
      else if (is_rows || is_memory || is_entry) region_q <= REGION_SLOT;
      else if (in_low) region_q <= REGION_CTRL;
      else region_q <= REGION_NONE;
    end
  end

  // ==========================================================================
  // Requests and refusals, setup phase
  // ==========================================================================
  logic               write;
  logic [ DATA_W-1:0] byte_mask;
  logic               command_ok;
  logic [        1:0] slot_busy;
  logic [NUM_ERR-1:0] err_mask;
  logic               unlisted;
  logic               read_only;

  assign write      = setup && apb.pwrite;
  assign command_ok = apb.pstrb[0] && apb.pstrb[1];
  for (genvar b = 0; b < 4; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{apb.pstrb[b]}};
  end
  assign err_mask = byte_mask[NUM_ERR-1:0];

  assign unlisted = !(is_id || is_build || is_ctrl || is_dec || is_status || is_err || is_irq_en
                      || is_prof_cmd || is_prof_status || is_arm || is_snap || is_cnt || is_hist
                      || is_rows || is_memory || is_entry);
  assign read_only = is_id || is_build || is_status || is_prof_status || is_cnt || is_hist;

  // A claim in this cycle counts as in use, so the claim wins a collision.
  assign slot_busy = (TX_PATH ? txctl.in_use : 2'b00) | rx_busy | {2{load_busy}};

  logic [    DATA_W-1:0] ctrl_next;
  logic [    DATA_W-1:0] dec_next;
  logic [   NUM_ERR-1:0] irq_en_next;
  logic [    ITER_W-1:0] iters_next;
  logic                  slot_write;
  logic                  slot_refused;
  logic                  load_request;
  logic                  load_slot;
  logic                  load_refused;
  logic                  load_start;
  logic                  dec_write;
  logic                  dec_refused;
  logic                  arm_request;
  logic                  arm_slot;
  logic [OH_COUNT_W-1:0] arm_lead;
  logic                  arm_refused;
  logic                  snap_take;
  logic                  address_error;

  assign ctrl_next = ((ctrl_q & ~byte_mask) | (apb.pwdata & byte_mask)) & CTRL_BITS;
  assign dec_next = ((dec_q & ~byte_mask) | (apb.pwdata & byte_mask)) & DEC_BITS;
  assign irq_en_next = (irq_en_q & ~err_mask) | (apb.pwdata[NUM_ERR-1:0] & err_mask);
  assign iters_next = dec_next[DEC_ITERS_LSB+:ITER_W];

  assign slot_write = write && (is_rows || is_memory || is_entry);
  assign slot_refused = slot_write && slot_busy[addr_slot];

  assign load_request = write && is_prof_cmd && command_ok && apb.pwdata[PCMD_LOAD];
  assign load_slot = apb.pwdata[PCMD_SLOT];
  assign load_refused = load_request && slot_busy[load_slot];
  assign load_start = load_request && !load_refused;

  assign dec_write = write && is_dec;
  assign dec_refused = dec_write && (iters_next == '0 || iters_next > ITERS_MAX);

  assign arm_request = write && is_arm && command_ok;
  assign arm_slot = apb.pwdata[ARM_SLOT];
  assign arm_lead = apb.pwdata[ARM_LEAD_LSB+:OH_COUNT_W];

  // The chain limit follows the memory of the chain being ended.
  profile_t [1:0] prof;
  logic     [8:0] chain_min;

  assign chain_min = (prof[txctl.active_slot].memory == MEMORY_LONG) ? CHAIN_MIN_M3 : CHAIN_MIN_M2;

  // The TX state seen here already includes any frame start of this cycle.
  always_comb begin
    arm_refused = 1'b0;
    if (!TX_PATH || !txctl.running) arm_refused = 1'b1;
    if (!slot_valid_q[arm_slot] || arm_slot == txctl.active_slot) arm_refused = 1'b1;
    if (txctl.pending) arm_refused = 1'b1;
    if (arm_lead < LEAD_MIN) arm_refused = 1'b1;
    if ({1'b0, txctl.chain_frames} + 9'(arm_lead) < chain_min) arm_refused = 1'b1;
    arm_refused = arm_refused && arm_request;
  end

  assign snap_take     = write && is_snap && command_ok && apb.pwdata[SNAP_TAKE];
  assign address_error = setup && (unlisted || (apb.pwrite && read_only));

  // ==========================================================================
  // Access phase
  // ==========================================================================
  // Every other write acts at the end of the access phase, from the decision
  // registered here. pwdata and pstrb still hold the same values there.
  logic                   ctrl_write_q;
  logic                   dec_write_q;
  logic                   irq_en_write_q;
  logic                   err_write_q;
  logic                   arm_q;
  logic                   arm_slot_q;
  logic [ OH_COUNT_W-1:0] arm_lead_q;
  logic                   snap_take_q;
  logic                   snap_clear_q;
  logic                   slot_refused_q;
  logic                   arm_refused_q;
  logic                   dec_refused_q;
  logic                   address_error_q;
  logic                   slot_write_q;
  logic                   rows_write_q;
  logic                   memory_write_q;
  logic                   entry_write_q;
  logic                   write_slot_q;
  logic [ENTRY_IDX_W-1:0] write_entry_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      pslverr_q       <= 1'b0;
      ctrl_write_q    <= 1'b0;
      dec_write_q     <= 1'b0;
      irq_en_write_q  <= 1'b0;
      err_write_q     <= 1'b0;
      arm_q           <= 1'b0;
      arm_slot_q      <= 1'b0;
      arm_lead_q      <= '0;
      snap_take_q     <= 1'b0;
      snap_clear_q    <= 1'b0;
      slot_refused_q  <= 1'b0;
      arm_refused_q   <= 1'b0;
      dec_refused_q   <= 1'b0;
      address_error_q <= 1'b0;
      slot_write_q    <= 1'b0;
    end else begin
      pslverr_q <= address_error || slot_refused || load_refused || dec_refused || arm_refused;
      ctrl_write_q <= write && is_ctrl;
      dec_write_q <= dec_write && !dec_refused;
      irq_en_write_q <= write && is_irq_en;
      err_write_q <= write && is_err;
      arm_q <= arm_request && !arm_refused;
      arm_slot_q <= arm_request && !arm_refused && arm_slot;
      arm_lead_q <= (arm_request && !arm_refused) ? arm_lead : '0;
      snap_take_q <= snap_take;
      snap_clear_q <= snap_take && apb.pwdata[SNAP_CLEAR];
      slot_refused_q <= slot_refused || load_refused;
      arm_refused_q <= arm_refused;
      dec_refused_q <= dec_refused;
      address_error_q <= address_error;
      slot_write_q <= slot_write && !slot_refused;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      rows_write_q   <= is_rows;
      memory_write_q <= is_memory;
      entry_write_q  <= is_entry;
      write_slot_q   <= addr_slot;
      write_entry_q  <= entry_idx;
    end
  end

  // --------------------------------------------------------------------------
  // APB response
  // --------------------------------------------------------------------------
  always_comb begin
    case (region_q)
      REGION_CTRL: apb.prdata = ctrl_data_q;
      REGION_CNT:  apb.prdata = cnt_data_q;
      REGION_HIST: apb.prdata = hist_data_q;
      REGION_SLOT: apb.prdata = slot_data_q;
      REGION_NONE: apb.prdata = '0;
      default:     apb.prdata = '0;
    endcase
  end

  assign apb.pready  = pready_int;
  assign apb.pslverr = pslverr_q;

  // ==========================================================================
  // Control registers
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl_q   <= '0;
      dec_q    <= '0;
      irq_en_q <= '0;
      dec_q[DEC_ITERS_LSB+:ITER_W]    <= ITER_W'(N_PROC);
      dec_q[DEC_OFFSET_LSB+:OFFSET_W] <= OFFSET_W'(DEC_OFFSET_RESET);
    end else begin
      if (ctrl_write_q) ctrl_q <= ctrl_next;
      if (dec_write_q) dec_q <= dec_next;
      if (irq_en_write_q) irq_en_q <= irq_en_next;
    end
  end

  // ==========================================================================
  // Error bits
  // ==========================================================================
  logic [NUM_ERR-1:0] err_event;
  logic [NUM_ERR-1:0] err_clear;

  always_comb begin
    err_event                   = '0;
    err_event[ERR_SLOT_IN_USE]  = slot_refused_q;
    err_event[ERR_PROF_ILLEGAL] = load_done && load_cause != CAUSE_NONE;
    err_event[ERR_ARM_REFUSED]  = arm_refused_q;
    err_event[ERR_ITER_RANGE]   = dec_refused_q;
    err_event[ERR_RX_SLOT_INV]  = rxctl.slot_invalid;
    err_event[ERR_UNANNOUNCED]  = rxctl.unannounced;
    err_event[ERR_TX_SLOT_INV]  = TX_PATH && txctl.start_refused;
    err_event[ERR_ADDR]         = address_error_q;
    err_event[ERR_UNCORR]       = rxctl.uncorrectable;
    err_event[ERR_LOCK_LOSS]    = rxctl.lock_loss;
  end

  assign err_clear = err_write_q ? apb.pwdata[NUM_ERR-1:0] & err_mask : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      err_q <= '0;
    end else begin
      err_q <= (err_q & ~err_clear) | err_event;
    end
  end

  assign irq = |(err_q & irq_en_q);

  // ==========================================================================
  // Profile slots
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_rows_q   <= '0;
      slot_memory_q <= '{default: MEMORY_RESET};
      slot_entry_q  <= '0;
    end else if (slot_write_q) begin
      if (rows_write_q && apb.pstrb[0]) slot_rows_q[write_slot_q] <= apb.pwdata[2:0];
      if (memory_write_q && apb.pstrb[0]) begin
        slot_memory_q[write_slot_q] <= apb.pwdata[MEM_W-1:0];
      end
      if (entry_write_q && apb.pstrb[0]) begin
        slot_entry_q[write_slot_q][write_entry_q].shift <= apb.pwdata[SHIFT_W-1:0];
      end
      if (entry_write_q && apb.pstrb[ENTRY_NZ/8]) begin
        slot_entry_q[write_slot_q][write_entry_q].nz <= apb.pwdata[ENTRY_NZ];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid_q <= '0;
      cause_q      <= '0;
    end else begin
      if (slot_write && !slot_refused) slot_valid_q[addr_slot] <= 1'b0;
      if (load_start) slot_valid_q[load_slot] <= 1'b0;
      if (load_done) begin
        slot_valid_q[load_done_slot] <= load_cause == CAUSE_NONE;
        cause_q[load_done_slot]      <= load_cause;
      end
    end
  end

  scw_regs_load #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_load (
      .clk        (clk),
      .rst        (rst),
      .start      (load_start),
      .start_slot (load_slot),
      .slot_rows  (slot_rows_q),
      .slot_memory(slot_memory_q),
      .slot_entry (slot_entry_q),
      .busy       (load_busy),
      .done       (load_done),
      .done_slot  (load_done_slot),
      .done_cause (load_cause),
      .prof       (prof)
  );

  // ==========================================================================
  // Outputs to the units
  // ==========================================================================
  assign cfg.prof          = prof;
  assign cfg.slot_valid    = slot_valid_q;
  assign cfg.iters         = dec_q[DEC_ITERS_LSB+:ITER_W];
  assign cfg.offset        = dec_q[DEC_OFFSET_LSB+:OFFSET_W];
  assign cfg.early_stop    = dec_q[DEC_EARLY_STOP];
  assign cfg.gate_open     = ctrl_q[CTRL_GATE_OPEN];
  assign cfg.tx_en         = ctrl_q[CTRL_TX_EN];
  assign cfg.rx_en         = ctrl_q[CTRL_RX_EN];
  assign cfg.tx_start_slot = ctrl_q[CTRL_TX_SLOT];
  assign cfg.tx_rst        = ctrl_q[CTRL_TX_SRST];
  assign cfg.rx_rst        = ctrl_q[CTRL_RX_SRST];

  assign txctl.arm         = arm_q;
  assign txctl.arm_slot    = arm_slot_q;
  assign txctl.arm_lead    = arm_lead_q;

  assign snap.take         = snap_take_q;
  assign snap.clear        = snap_clear_q;

  // The TX state already holds the effect of any frame start or commit of
  // this cycle, so the events themselves are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{apb.pprot, txctl.pending_slot, txctl.frame_start, txctl.commit};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
