// ============================================================================
// scw_txword_if.sv : transmit line words between framer and encoder
// ============================================================================

interface scw_txword_if;
  import scw_pkg::*;

  logic                   valid;
  logic [WORD_BITS-1:0]   data;
  logic [PHASE_W-1:0]     phase;
  logic [POS_W-1:0]       pos;
  logic                   slot;
  logic                   chain_start;
  logic                   term;

  modport src(
      output valid,
      output data,
      output phase,
      output pos,
      output slot,
      output chain_start,
      output term
  );

  modport dst(
      input valid,
      input data,
      input phase,
      input pos,
      input slot,
      input chain_start,
      input term
  );
endinterface
