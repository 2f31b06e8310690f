// ============================================================================
// tb_apb_bfm.sv : APB4 driver and firmware calls
// ============================================================================

interface tb_apb_bfm (
    input logic clk
);

  import scw_pkg::*;
  import scw_regmap_pkg::*;
  import tb_pkg::*;

  logic        [15:0] paddr;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;

  // Last status read and counter snapshot
  logic        [31:0] status;
  logic        [31:0] counters        [NUM_CNT_WORDS];
  int unsigned        accesses;
  int unsigned        wait_limit = 16;

  // CTRL bits that every firmware CTRL write keeps set
  logic        [31:0] ctrl_keep = '0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ==========================================================================
  // Raw transfers
  // ==========================================================================
  // Every task is entered just after a rising edge and returns just after one.
  // Signals change on the falling edge, so a transfer that follows another at
  // once keeps psel high, and the bus drops to idle only when none follows.
  bit busy = 0;

  // Slots whose entries still hold their reset value of zero
  bit slot_clear[2] = '{1'b0, 1'b0};

  function automatic void block_reset();
    slot_clear = '{1'b1, 1'b1};
  endfunction

  always @(negedge clk) begin
    if (!busy) begin
      psel    = 1'b0;
      penable = 1'b0;
    end
  end

  task automatic transfer(input logic [15:0] addr, input bit write, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    busy = 1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'h0;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'b010;
    @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) begin
      waits++;
      if (waits > wait_limit) $fatal(1, "apb: no pready after %0d cycles at 0x%04h", waits, addr);
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    busy  = 0;
    accesses++;
    if (write && !err) begin
      for (int s = 0; s < 2; s++) begin
        if (addr[15:12] == slot_base(s)[15:12]) slot_clear[s] = 0;
      end
    end
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, output bit err,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    transfer(addr, 1'b1, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    transfer(addr, 1'b0, 32'h0, 4'h0, data, err);
  endtask

  // Write that must be accepted
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    apb_write(addr, data, err);
    if (err) $error("apb: write 0x%08h to 0x%04h refused", data, addr);
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb_read(addr, data, err);
    if (err) $error("apb: read of 0x%04h refused", addr);
  endtask

  // ==========================================================================
  // Firmware calls
  // ==========================================================================
  function automatic logic [15:0] slot_base(int slot);
    return REG_SLOT_BASE + 16'(slot) * REG_SLOT_STRIDE;
  endfunction

  function automatic logic [15:0] entry_addr(int slot, int m, int j, int c);
    return slot_base(slot) + SLOT_ENTRY_BASE + 16'(4 * ((4 * m + j) * 24 + c));
  endfunction

  // Writes model profile id into a slot and loads it. Returns the load
  // cause, or -1 when a write or the command was refused.
  task automatic scw_prof_load(input int slot, input int id, output int cause);
    bit          err;
    bit          refused = 0;
    bit          sparse = slot_clear[slot];
    logic [31:0] entry;
    logic [31:0] data;
    int          polls = 0;

    apb_write(slot_base(slot) + SLOT_ROWS, 32'(scw_dpi_prof_rows(id)), err);
    refused |= err;
    apb_write(slot_base(slot) + SLOT_MEMORY, 32'(scw_dpi_prof_memory(id)), err);
    refused |= err;
    for (int m = 0; m < NUM_MATS; m++) begin
      for (int j = 0; j < MAX_ROWS; j++) begin
        for (int c = 0; c < NUM_COLS; c++) begin
          // A slot untouched since reset reads zero, so only its nonzero
          // entries are written, as firmware does after a block reset
          entry = 32'(tb_prof_entry(id, m, j, c));
          if (sparse && entry == '0) continue;
          apb_write(entry_addr(slot, m, j, c), entry, err);
          refused |= err;
        end
      end
    end
    apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | slot), err);
    refused |= err;

    // Busy poll
    do begin
      read_ok(REG_PROF_STATUS, data);
      polls++;
      if (polls > 200) $fatal(1, "apb: profile load of slot %0d never ends", slot);
    end while (data[PST_BUSY]);

    cause = int'(slot == 0 ? data[PST_CAUSE0+:4] : data[PST_CAUSE1+:4]);
    if (refused) cause = -1;
  endtask

  // Loads a legal model profile and checks that the slot turns valid
  task automatic load_legal(input int slot, input int id);
    int          cause;
    logic [31:0] data;
    scw_prof_load(slot, id, cause);
    if (cause != 0) $error("apb: profile %0d in slot %0d gave cause %0d", id, slot, cause);
    read_ok(REG_PROF_STATUS, data);
    if (!data[PST_VALID+slot]) $error("apb: slot %0d not valid after load", slot);
  endtask

  task automatic scw_prof_arm(input int slot, input int lead, output bit err);
    apb_write(REG_ARM, 32'((lead << ARM_LEAD_LSB) | slot), err);
  endtask

  task automatic scw_set_iters(input int iters, output bit err);
    logic [31:0] data;
    read_ok(REG_DEC, data);
    data[DEC_ITERS_LSB+:ITER_W] = ITER_W'(iters);
    apb_write(REG_DEC, data, err);
  endtask

  task automatic scw_set_offset(input int offset);
    logic [31:0] data;
    read_ok(REG_DEC, data);
    data[DEC_OFFSET_LSB+:OFFSET_W] = OFFSET_W'(offset);
    write_ok(REG_DEC, data);
  endtask

  task automatic scw_status(input bit clear = 0);
    read_ok(REG_STATUS, status);
    write_ok(REG_SNAP, 32'((1 << SNAP_TAKE) | (32'(clear) << SNAP_CLEAR)));
    for (int word = 0; word < NUM_CNT_WORDS; word++) begin
      read_ok(REG_CNT_BASE + 16'(4 * word), counters[word]);
    end
  endtask

  function automatic longint unsigned counter48(int word);
    return {16'(counters[word+1]), counters[word]};
  endfunction

  task automatic ctrl_write(input bit tx_en, input bit rx_en, input int tx_slot, input bit tx_srst,
                            input bit rx_srst);
    write_ok(REG_CTRL,
             32'((32'(tx_en) << CTRL_TX_EN) | (32'(rx_en) << CTRL_RX_EN) |
                           (32'(tx_slot) << CTRL_TX_SLOT) | (32'(tx_srst) << CTRL_TX_SRST) |
                           (32'(rx_srst) << CTRL_RX_SRST)) | ctrl_keep);
  endtask

endinterface
