// ============================================================================
// scw_link_if.sv : check state from one processor to the next
// ============================================================================

interface scw_link_if;
  import scw_pkg::*;

  // Row part of the row block read in slot s, held over slot s
  rb_rows_t     rows;
  // Signs of phase k, in the cycle of the read of phase k
  phase_signs_t signs;

  modport src(output rows, output signs);

  modport dst(input rows, input signs);
endinterface
