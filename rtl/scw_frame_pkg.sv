// ============================================================================
// scw_frame_pkg.sv : last-frame positions under coupling memory M
// ============================================================================

package scw_frame_pkg;

  import scw_pkg::*;

  // A memory field other than 3 counts as 2, because only an invalid slot can
  // hold one.
  function automatic logic [POS_W-1:0] frame_memory(logic [MEM_W-1:0] memory);
    return (int'(memory) == MAX_MEMORY) ? POS_W'(MAX_MEMORY) : POS_W'(MIN_MEMORY);
  endfunction

  // First termination position, 12 - M
  function automatic logic [POS_W-1:0] term_first_pos(logic [MEM_W-1:0] memory);
    return POS_W'(POS_PER_FRAME) - frame_memory(memory);
  endfunction

  // CRC positions, 12 - 2M to 11 - M
  function automatic logic [POS_W-1:0] crc_first_pos(logic [MEM_W-1:0] memory);
    return POS_W'(POS_PER_FRAME) - POS_W'(2) * frame_memory(memory);
  endfunction

  function automatic logic [POS_W-1:0] crc_last_pos(logic [MEM_W-1:0] memory);
    return POS_W'(POS_PER_FRAME - 1) - frame_memory(memory);
  endfunction

endpackage
