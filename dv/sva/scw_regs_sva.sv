// ============================================================================
// scw_regs_sva.sv : register block protocol and slot checks
// ============================================================================

module scw_regs_sva
  import scw_pkg::*;
  import scw_regmap_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic        pready,
    input logic        pslverr,
    input logic        slot_write,
    input logic        slot_refused,
    input logic        sel_slot,
    input logic        load_start,
    input logic        load_busy,
    input logic        load_done,
    input logic [ 3:0] load_cause,
    input logic [ 1:0] load_memory,
    input logic [ 1:0] slot_valid,
    input logic [ 1:0] claim,
    input logic        arm,
    input logic [ 3:0] arm_lead,
    input logic        pending,
    input logic        take,
    input logic [31:0] dec,
    input logic        dec_refused,
    input logic        dec_load
);

  // ==========================================================================
  // APB4 requester
  // ==========================================================================
  property p_setup_to_access;
    @(posedge clk) psel && !penable |=> psel && penable;
  endproperty

  property p_access_after_setup;
    @(posedge clk) psel && penable |-> $past(
        psel
    );
  endproperty

  property p_held_transfer;
    @(posedge clk) psel && !(penable && pready) |=> $stable(
        paddr
    ) && $stable(
        pwrite
    ) && psel;
  endproperty

  a_setup_to_access :
  assume property (p_setup_to_access);
  a_access_after_setup :
  assume property (p_access_after_setup);
  a_held_transfer :
  assume property (p_held_transfer);

  // ==========================================================================
  // APB4 completer
  // ==========================================================================
  // Registered outputs hold random state until the first reset edge, so
  // their checks start on the edge after it and then also cover the reset.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  property p_pready_reset;
    @(posedge clk) pready == !rst;
  endproperty

  property p_pslverr_access;
    @(posedge clk) reset_seen && pslverr |-> psel && penable && pready;
  endproperty

  // The refusal is decided in the setup phase and only registered after it
  property p_pslverr_registered;
    @(posedge clk) disable iff (rst) pslverr |-> $past(
        psel && !penable
    );
  endproperty

  as_pready_reset :
  assert property (p_pready_reset);
  as_pslverr_access :
  assert property (p_pslverr_access);
  as_pslverr_registered :
  assert property (p_pslverr_registered);

  // ==========================================================================
  // Profile slots
  // ==========================================================================
  // The receive path only claims a valid slot.
  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_claim_valid :
    assume property (@(posedge clk) disable iff (rst) claim[s] |-> slot_valid[s]);
  end

  property p_write_clears_valid;
    @(posedge clk) disable iff (rst) slot_write && !slot_refused |=> !slot_valid[$past(
        sel_slot
    )];
  endproperty

  property p_load_length;
    @(posedge clk) disable iff (rst) load_start |=> load_busy [* 30] ##1 !load_busy;
  endproperty

  property p_load_single;
    @(posedge clk) disable iff (rst) load_start |-> !load_busy;
  endproperty

  // A legal profile has memory 2 or 3
  property p_legal_memory;
    @(posedge clk) disable iff (rst) load_done && load_cause == CAUSE_NONE |-> load_memory == 2'(
        MIN_MEMORY
    ) || load_memory == 2'(MAX_MEMORY);
  endproperty

  as_write_clears_valid :
  assert property (p_write_clears_valid);
  as_legal_memory :
  assert property (p_legal_memory);
  as_load_length :
  assert property (p_load_length);
  as_load_single :
  assert property (p_load_single);

  // ==========================================================================
  // Arm and snapshot
  // ==========================================================================
  property p_arm_not_pending;
    @(posedge clk) disable iff (rst) arm |-> !pending;
  endproperty

  property p_arm_lead;
    @(posedge clk) disable iff (rst) arm |-> arm_lead >= 4'(MIN_LEAD);
  endproperty

  property p_arm_pulse;
    @(posedge clk) disable iff (rst) arm |=> !arm;
  endproperty

  property p_take_in_access;
    @(posedge clk) reset_seen && take |-> psel && penable && pready && pwrite;
  endproperty

  as_arm_not_pending :
  assert property (p_arm_not_pending);
  as_arm_pulse :
  assert property (p_arm_pulse);
  as_arm_lead :
  assert property (p_arm_lead);
  as_take_in_access :
  assert property (p_take_in_access);

  // ==========================================================================
  // Decoder settings
  // ==========================================================================
  // DEC, EARLY_STOP with it, moves only on an accepted write
  property p_dec_write_only;
    @(posedge clk) disable iff (rst) !dec_load |=> $stable(dec);
  endproperty

  property p_dec_refused_kept;
    @(posedge clk) disable iff (rst) dec_refused |=> !dec_load;
  endproperty

  as_dec_write_only :
  assert property (p_dec_write_only);
  as_dec_refused_kept :
  assert property (p_dec_refused_kept);

endmodule

bind scw_regs scw_regs_sva u_scw_regs_sva (
    .clk         (clk),
    .rst         (rst),
    .psel        (apb.psel),
    .penable     (apb.penable),
    .pwrite      (apb.pwrite),
    .paddr       (apb.paddr),
    .pready      (apb.pready),
    .pslverr     (apb.pslverr),
    .slot_write  (slot_write),
    .slot_refused(slot_refused),
    .sel_slot    (addr_slot),
    .load_start  (load_start),
    .load_busy   (load_busy),
    .load_done   (load_done),
    .load_cause  (load_cause),
    .load_memory (prof[load_done_slot].memory),
    .slot_valid  (slot_valid_q),
    .claim       (rxctl.claim),
    .arm         (txctl.arm),
    .arm_lead    (txctl.arm_lead),
    .pending     (txctl.pending),
    .take        (snap.take),
    .dec         (dec_q),
    .dec_refused (dec_refused),
    .dec_load    (dec_write_q)
);
