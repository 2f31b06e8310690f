// ============================================================================
// scw_rxctl_if.sv : receive path state reported to the registers
// ============================================================================

interface scw_rxctl_if;
  // Slots carried anywhere in the receive path, or armed
  logic [1:0] in_use;
  // Slots that the receive path starts to use in this cycle
  logic [1:0] claim;
  // Slots of a voted arm on its way to the window control
  logic [1:0] arm_pending;

  logic       lock;
  logic       running;
  logic       rx_slot;
  logic       armed;

  // Error events, one cycle each
  logic       slot_invalid;
  logic       unannounced;
  logic       uncorrectable;
  logic       lock_loss;

  modport regs(
      input in_use,
      input claim,
      input arm_pending,
      input lock,
      input running,
      input rx_slot,
      input armed,
      input slot_invalid,
      input unannounced,
      input uncorrectable,
      input lock_loss
  );

  modport wctl(
      output in_use,
      output claim,
      output running,
      output rx_slot,
      output armed,
      output slot_invalid,
      output unannounced
  );

  modport align(output lock, output lock_loss);

  modport ohp(output uncorrectable, output arm_pending);
endinterface
