// ============================================================================
// scw_event_if.sv : counter events from every unit
// ============================================================================

interface scw_event_if;
  import scw_pkg::*;

  // Aligner
  logic                lock_gain;
  logic                lock_loss;
  logic                aw_miss;
  logic                gap_word;

  // Window exit, one event per position
  logic                exit_valid;
  logic [BITCNT_W-1:0] corr_bits;
  logic [BITCNT_W-1:0] dec_bits;
  logic                hist_valid;
  logic [HIST_W-1:0]   hist_bin;
  logic [UPD_W-1:0]    updates;

  // Window control
  logic                rx_switch;
  logic                unannounced;

  // Deframer
  logic                uncorr_pos;
  logic                rx_block;
  logic                rx_marked;

  // Framer
  logic                tx_block;

  modport align(
      output lock_gain,
      output lock_loss,
      output aw_miss,
      output gap_word
  );

  modport exitp(
      output exit_valid,
      output corr_bits,
      output dec_bits,
      output hist_valid,
      output hist_bin,
      output updates
  );

  modport wctl(
      output rx_switch,
      output unannounced
  );

  modport ohp(
      output uncorr_pos,
      output rx_block,
      output rx_marked
  );

  modport tx(output tx_block);

  modport stat(
      input lock_gain,
      input lock_loss,
      input aw_miss,
      input gap_word,
      input exit_valid,
      input corr_bits,
      input dec_bits,
      input hist_valid,
      input hist_bin,
      input updates,
      input rx_switch,
      input unannounced,
      input uncorr_pos,
      input rx_block,
      input rx_marked,
      input tx_block
  );
endinterface
