// ============================================================================
// scw_entry_if.sv : window control to window memory
// ============================================================================

interface scw_entry_if;
  import scw_pkg::*;

  // Slot timer phase of the next cycle
  logic       [  PHASE_W-1:0] phase_lead;

  // Loss of lock clears every record in the window
  logic                       flush;

  // Cell 0, the word that entered stage 0 in the cycle before, and the
  // channel signs of the word entering now
  post_word_t                 word;
  logic       [WORD_BITS-1:0] chan_sign;

  // Record of the entering position, loaded at its word 0
  pos_tag_t                   tag;
  rb_desc_t                   desc;

  // Slots carried by the window records and the exit margin
  logic       [          1:0] busy;

  modport wctl(
      output phase_lead,
      output flush,
      output word,
      output chan_sign,
      output tag,
      output desc,
      input busy
  );

  modport mem(
      input phase_lead,
      input flush,
      input word,
      input chan_sign,
      input tag,
      input desc,
      output busy
  );
endinterface
