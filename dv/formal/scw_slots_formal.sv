// ============================================================================
// scw_slots_formal.sv : profile slot ownership proof harness
// ============================================================================

module scw_slots_formal
  import scw_pkg::*;
  import scw_regmap_pkg::*;
#(
    parameter int PROF_BITS  = $bits(profile_t),
    parameter int PROF_BIT_W = $clog2(PROF_BITS)
) (
    input logic clk,
    input logic rst,

    // APB4 requester
    input logic [ADDR_W-1:0] paddr,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [DATA_W-1:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [       2:0] pprot,

    // TX path state
    input logic                  tx_running,
    input logic                  tx_active_slot,
    input logic                  tx_pending,
    input logic                  tx_pending_slot,
    input logic [OH_COUNT_W-1:0] tx_countdown,
    input logic [           7:0] tx_chain_frames,
    input logic [           1:0] tx_in_use,
    input logic                  tx_frame_start,
    input logic                  tx_commit,
    input logic                  tx_start_refused,

    // Receive path state
    input logic [1:0] rx_in_use,
    input logic [1:0] rx_claim,
    input logic [1:0] rx_arm_pending,
    input logic       rx_lock,
    input logic       rx_running,
    input logic       rx_slot,
    input logic       rx_armed,
    input logic       rx_slot_invalid,
    input logic       rx_unannounced,
    input logic       rx_uncorrectable,
    input logic       rx_lock_loss,

    // Counter snapshot
    input logic [NUM_CNT_WORDS-1:0][DATA_W-1:0] cnt,
    input logic [    HIST_BINS-1:0][DATA_W-1:0] hist,

    // Profile bit under watch, fixed for the whole run
    input logic [PROF_BIT_W-1:0] pick
);

  localparam int LOAD_CYCLES = 30;
  localparam logic [3:0] SLOT0_PAGE = REG_SLOT_BASE[15:12];
  localparam logic [3:0] SLOT1_PAGE = SLOT0_PAGE + REG_SLOT_STRIDE[15:12];

  // ==========================================================================
  // Unit
  // ==========================================================================
  scw_apb_if apb ();
  scw_cfg_if cfg ();
  scw_txctl_if txctl ();
  scw_rxctl_if rxctl ();
  scw_statrd_if snap ();
  logic irq;

  assign apb.paddr   = paddr;
  assign apb.psel    = psel;
  assign apb.penable = penable;
  assign apb.pwrite  = pwrite;
  assign apb.pwdata  = pwdata;
  assign apb.pstrb   = pstrb;
  assign apb.pprot   = pprot;

  assign txctl.running       = tx_running;
  assign txctl.active_slot   = tx_active_slot;
  assign txctl.pending       = tx_pending;
  assign txctl.pending_slot  = tx_pending_slot;
  assign txctl.countdown     = tx_countdown;
  assign txctl.chain_frames  = tx_chain_frames;
  assign txctl.in_use        = tx_in_use;
  assign txctl.frame_start   = tx_frame_start;
  assign txctl.commit        = tx_commit;
  assign txctl.start_refused = tx_start_refused;

  assign rxctl.in_use        = rx_in_use;
  assign rxctl.claim         = rx_claim;
  assign rxctl.arm_pending   = rx_arm_pending;
  assign rxctl.lock          = rx_lock;
  assign rxctl.running       = rx_running;
  assign rxctl.rx_slot       = rx_slot;
  assign rxctl.armed         = rx_armed;
  assign rxctl.slot_invalid  = rx_slot_invalid;
  assign rxctl.unannounced   = rx_unannounced;
  assign rxctl.uncorrectable = rx_uncorrectable;
  assign rxctl.lock_loss     = rx_lock_loss;

  assign snap.cnt  = cnt;
  assign snap.hist = hist;

  scw_regs #(
      .TX_PATH  (1'b1),
      .HISTOGRAM(1'b1)
  ) u_regs (
      .clk  (clk),
      .rst  (rst),
      .apb  (apb),
      .cfg  (cfg),
      .txctl(txctl),
      .rxctl(rxctl),
      .snap (snap),
      .irq  (irq)
  );

  // ==========================================================================
  // Reset and past values
  // ==========================================================================
  logic                  init_q = 1'b1;
  logic                  rst_q;
  logic                  setup_q;
  logic [    ADDR_W-1:0] paddr_q;
  logic                  pwrite_q;
  logic [    DATA_W-1:0] pwdata_q;
  logic [           3:0] pstrb_q;
  logic [           1:0] slot_valid_q;
  logic [PROF_BIT_W-1:0] pick_q;
  logic [           1:0] prof_bit;
  logic [           1:0] prof_bit_q;
  logic [           1:0] busy_q;
  logic                  checking;

  always @(posedge clk) begin
    init_q       <= 1'b0;
    rst_q        <= rst;
    setup_q      <= psel && !penable;
    paddr_q      <= paddr;
    pwrite_q     <= pwrite;
    pwdata_q     <= pwdata;
    pstrb_q      <= pstrb;
    slot_valid_q <= cfg.slot_valid;
    pick_q       <= pick;
    prof_bit_q   <= prof_bit;
  end

  assign checking = !init_q && !rst;

  // One arbitrary bit of each profile stands for all of them
  for (genvar s = 0; s < 2; s++) begin : g_prof_bit
    assign prof_bit[s] = cfg.prof[s][pick];
  end

  // ==========================================================================
  // Requester and path rules
  // ==========================================================================
  // Slot use is left free, except that the receive path claims only a valid
  // slot.
  always_comb begin
    if (init_q) assume (rst);
    if (!init_q) assume (pick == pick_q);
    assume (int'(pick) < PROF_BITS);
    if (rst) assume (!psel && !penable);
    if (penable) assume (psel && setup_q);
    if (setup_q && !rst) begin
      assume (psel && penable && paddr == paddr_q && pwrite == pwrite_q);
      assume (pwdata == pwdata_q && pstrb == pstrb_q);
    end
    for (int s = 0; s < 2; s++) begin
      if (rx_claim[s]) assume (cfg.slot_valid[s]);
    end
  end

  // ==========================================================================
  // Accesses
  // ==========================================================================
  logic       write;
  logic [1:0] slot_access;
  logic       load_command;
  logic       load_slot;
  logic [1:0] in_use;
  logic [5:0] load_left_q;
  logic       loading;

  assign write          = psel && penable && pwrite && !rst;
  assign slot_access[0] = write && paddr[15:12] == SLOT0_PAGE;
  assign slot_access[1] = write && paddr[15:12] == SLOT1_PAGE;
  assign load_command   = write && paddr == REG_PROF_CMD && pstrb[0] && pstrb[1]
                          && pwdata[PCMD_LOAD];
  assign load_slot      = pwdata[PCMD_SLOT];
  assign in_use         = tx_in_use | rx_in_use | rx_claim | rx_arm_pending;
  assign loading        = load_left_q != '0;

  // A load runs for 30 cycles after the access that starts it
  always @(posedge clk) begin
    if (rst) load_left_q <= '0;
    else if (load_command && !apb.pslverr) load_left_q <= 6'(LOAD_CYCLES);
    else if (loading) load_left_q <= load_left_q - 1'b1;
  end

  always @(posedge clk) busy_q <= rst ? 2'b00 : in_use;

  always @(posedge clk) begin
    if (!init_q) load_count : assert (load_left_q <= 6'(LOAD_CYCLES));
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================
  for (genvar s = 0; s < 2; s++) begin : g_slot
    always @(posedge clk) begin
      if (checking) begin
        // The refusal is decided in the setup cycle, one cycle before the
        // access, so it follows the slot use of that cycle (busy_q)
        write_refused : assert (!slot_access[s] || !(busy_q[s] || loading) || apb.pslverr);
        load_refused :
        assert (!load_command || load_slot != 1'(s) || !(busy_q[s] || loading) || apb.pslverr);
      end
      if (checking && !rst_q) begin
        held_valid : assert (!busy_q[s] || !slot_valid_q[s] || cfg.slot_valid[s]);
        held_profile : assert (!busy_q[s] || !slot_valid_q[s] || prof_bit[s] == prof_bit_q[s]);
      end
    end
  end

  // ==========================================================================
  // Load engine lemmas
  // ==========================================================================
  // Proved with the profile property so that its induction need not run a
  // whole load. A column is written only while a load runs, and the slot
  // under load is never valid.
  always @(posedge clk) begin
    if (checking) begin
      lemma_column_busy : assert (!u_regs.u_load.column_valid_q || u_regs.u_load.busy_q);
      lemma_load_invalid :
      assert (!u_regs.u_load.busy_q || !cfg.slot_valid[u_regs.u_load.slot_q]);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(posedge clk) begin
    if (checking) begin
      refused_write : cover (slot_access[0] && tx_in_use[0] && apb.pslverr);
      accepted_write : cover (slot_access[1] && !apb.pslverr);
      arm_refused_write : cover (slot_access[1] && rx_arm_pending[1] && apb.pslverr);
      load_started : cover (load_command && !apb.pslverr && !rst_q);
    end
  end

endmodule
