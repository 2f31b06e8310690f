// ============================================================================
// scw_cfg_if.sv : register settings seen by every unit
// ============================================================================

interface scw_cfg_if;
  import scw_pkg::*;

  // Profile slots
  profile_t [1:0]      prof;
  logic [1:0]          slot_valid;

  // Decoder settings, sampled as each position enters
  logic [ITER_W-1:0]   iters;
  logic [OFFSET_W-1:0] offset;
  logic                early_stop;

  // Path control
  logic                tx_en;
  logic                rx_en;
  logic                tx_start_slot;
  logic                tx_rst;
  logic                rx_rst;

  // Processor clock gates held open
  logic                gate_open;

  modport regs(
      output prof,
      output slot_valid,
      output iters,
      output offset,
      output early_stop,
      output tx_en,
      output rx_en,
      output tx_start_slot,
      output tx_rst,
      output rx_rst,
      output gate_open
  );

  modport unit(
      input prof,
      input slot_valid,
      input iters,
      input offset,
      input early_stop,
      input tx_en,
      input rx_en,
      input tx_start_slot,
      input tx_rst,
      input rx_rst,
      input gate_open
  );
endinterface
