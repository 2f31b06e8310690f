// ============================================================================
// scw_slots_sva.sv : profile slot ownership assertions
// ============================================================================

module scw_slots_sva
  import scw_pkg::*;
  import scw_regmap_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic     [ADDR_W-1:0]  paddr,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic     [DATA_W-1:0]  pwdata,
    input logic     [       1:0]  pstrb,
    input logic                   pslverr,
    input logic     [       1:0]  tx_in_use,
    input logic     [       1:0]  rx_in_use,
    input logic     [       1:0]  rx_claim,
    input logic     [       1:0]  rx_arm_pending,
    input logic     [       1:0]  slot_valid,
    input profile_t [       1:0]  prof
);

  localparam int LOAD_CYCLES = 30;
  localparam logic [3:0] SLOT0_PAGE = REG_SLOT_BASE[15:12];
  localparam logic [3:0] SLOT1_PAGE = SLOT0_PAGE + REG_SLOT_STRIDE[15:12];

  default clocking cb @(posedge clk);
  endclocking

  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  default disable iff (rst || !reset_seen);

  // ==========================================================================
  // Accesses
  // ==========================================================================
  logic       write;
  logic [1:0] slot_access;
  logic       load_command;
  logic [1:0] in_use;
  logic [5:0] load_left_q;
  logic       loading;

  assign write          = psel && penable && pwrite && !rst;
  assign slot_access[0] = write && paddr[15:12] == SLOT0_PAGE;
  assign slot_access[1] = write && paddr[15:12] == SLOT1_PAGE;
  assign load_command   = write && paddr == REG_PROF_CMD && pstrb[0] && pstrb[1]
                          && pwdata[PCMD_LOAD];
  assign in_use         = tx_in_use | rx_in_use | rx_claim | rx_arm_pending;
  assign loading        = load_left_q != '0;

  always @(posedge clk) begin
    if (rst) load_left_q <= '0;
    else if (load_command && !pslverr) load_left_q <= 6'(LOAD_CYCLES);
    else if (loading) load_left_q <= load_left_q - 1'b1;
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================
  for (genvar s = 0; s < 2; s++) begin : g_slot
    // The refusal follows the slot use of the setup cycle, one cycle earlier
    a_write_refused :
    assert property (slot_access[s] && ($past(in_use[s]) || loading) |-> pslverr);
    a_load_refused :
    assert property (load_command && pwdata[PCMD_SLOT] == 1'(s) && ($past(in_use[s]) || loading)
                     |-> pslverr);
    a_held_valid :
    assert property (in_use[s] && slot_valid[s] |=> slot_valid[s] || rst);
    a_held_profile :
    assert property (in_use[s] && slot_valid[s] |=> $stable(prof[s]) || rst);
    a_claim_valid :
    assert property (rx_claim[s] |-> slot_valid[s]);
  end

endmodule

bind scw_regs scw_slots_sva u_slots_sva (
    .clk           (clk),
    .rst           (rst),
    .paddr         (apb.paddr),
    .psel          (apb.psel),
    .penable       (apb.penable),
    .pwrite        (apb.pwrite),
    .pwdata        (apb.pwdata),
    .pstrb         (apb.pstrb[1:0]),
    .pslverr       (apb.pslverr),
    .tx_in_use     (TX_PATH ? txctl.in_use : 2'b00),
    .rx_in_use     (rxctl.in_use),
    .rx_claim      (rxctl.claim),
    .rx_arm_pending(rxctl.arm_pending),
    .slot_valid    (cfg.slot_valid),
    .prof          (cfg.prof)
);

// ============================================================================
// Receive slot use up to the client port
// ============================================================================
// The checker keeps the slot of every block in the deframer's queue, taken
// from the exit word that completes the block, and checks that the slot is
// still in receive use in the cycle in which the block leaves.
/* verilator lint_off DECLFILENAME */
module scw_rxuse_sva #(
    parameter int DEPTH = 32
) (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       word_slot,
    input logic       push,
    input logic       tvalid,
    input logic [1:0] in_use
);

  localparam int PTR_W = $clog2(DEPTH);

  default clocking cb @(posedge clk);
  endclocking

  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  default disable iff (rst || !reset_seen);

  logic             shift_slot_q;
  logic [DEPTH-1:0] block_slot_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic             head_slot;

  assign head_slot = block_slot_q[read_ptr_q];

  always @(posedge clk) begin
    shift_slot_q <= word_slot;
    if (rst || flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push) begin
        block_slot_q[write_ptr_q] <= shift_slot_q;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (tvalid) read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  a_block_slot_in_use :
  assert property (tvalid |-> in_use[head_slot]);

endmodule
/* verilator lint_on DECLFILENAME */

bind scw_top scw_rxuse_sva u_rxuse_sva (
    .clk      (clk),
    .rst      (rx_rst),
    .flush    (u_ohp.flush),
    .word_slot(u_ohp.word_tag.slot),
    .push     (u_ohp.u_asm.push),
    .tvalid   (u_ohp.u_asm.tvalid),
    .in_use   (rxctl.in_use)
);
