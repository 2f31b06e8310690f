// ============================================================================
// scw_txfrm_gear.sv : overhead, block gearbox and last-frame CRC
// ============================================================================

module scw_txfrm_gear
  import scw_pkg::*, scw_frame_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst,
    input  logic                               frame_start,
    input  logic                               desc_slot,
    input  logic                               desc_short,
    input  logic                               desc_last,
    input  logic             [      MEM_W-1:0] desc_memory,
    input  logic                               desc_chain_start,
    input  logic                               desc_ann_valid,
    input  logic                               desc_ann_slot,
    input  logic             [ OH_COUNT_W-1:0] desc_countdown,
    input  logic             [BLOCK_IDX_W-1:0] desc_blocks,
    input  logic             [   CLIENT_W-1:0] head,
    input  logic             [   CLIENT_W-1:0] next,
    output logic                               pop,
    output logic                               need_head,
    output logic                               need_next,
           scw_txword_if.src                   to_enc
);

  localparam int WORD_IDX_MAX = WORDS_PER_FRAME - 1;
  localparam int WINDOW_OFFSET_W = $clog2(OH_BITS + CLIENT_W);
  localparam int WINDOW_BITS = OH_BITS + 2 * CLIENT_W;
  localparam int LAST_PHASE = NUM_PHASES - 1;

  typedef struct packed {
    logic [BLOCK_IDX_W-1:0]     block;
    logic [WINDOW_OFFSET_W-1:0] offset;
    logic                       pop;
    logic                       need_head;
    logic                       need_next;
  } gear_t;

  // The word counter is not reset and runs on past the frame until the first
  // frame start, so the tables cover every count and read zero past the frame.
  // A shorter table would give x there in simulation and any value in gates.
  typedef gear_t [2**WORD_IDX_W-1:0] gear_table_t;

  typedef struct packed {
    logic                   slot;
    logic                   short_rows;
    logic                   last;
    logic [MEM_W-1:0]       memory;
    logic                   chain_start;
    logic                   ann_valid;
    logic                   ann_slot;
    logic [OH_COUNT_W-1:0]  countdown;
    logic [BLOCK_IDX_W-1:0] blocks;
  } frame_t;

  // --------------------------------------------------------------------------
  // Word placement
  // --------------------------------------------------------------------------
  // Word w of a frame starts at information bit start(w). The window of a
  // word is the overhead followed by block slots b and b+1, where b is the
  // slot that holds the word's first bit, and offset is that bit's place in
  // the window.
  function automatic int word_start(int k, int word);
    return (word / NUM_PHASES) * k * Z + (word % NUM_PHASES) * GROUP_COLS * Z;
  endfunction

  function automatic int word_block(int k, int word);
    int start = word_start(k, word);
    return (start < OH_BITS) ? 0 : (start - OH_BITS) / CLIENT_W;
  endfunction

  function automatic gear_table_t gear_table(int k);
    gear_table_t table_out = '0;
    for (int word = 0; word < WORDS_PER_FRAME; word++) begin
      int start = word_start(k, word);
      int block = word_block(k, word);
      int length = (word % NUM_PHASES < LAST_PHASE) ? GROUP_COLS * Z :
          (k - (NUM_PHASES - 1) * GROUP_COLS) * Z;
      table_out[word].block = BLOCK_IDX_W'(block);
      table_out[word].offset = WINDOW_OFFSET_W'(start - CLIENT_W * block);
      table_out[word].pop = (word == WORD_IDX_MAX) || word_block(k, word + 1) > block;
      table_out[word].need_head = length > 0 && start + length > OH_BITS + CLIENT_W * block;
      table_out[word].need_next = start + length > OH_BITS + CLIENT_W * (block + 1);
    end
    return table_out;
  endfunction

  localparam gear_table_t GEAR_R4 = gear_table(NUM_COLS - 4);
  localparam gear_table_t GEAR_R3 = gear_table(NUM_COLS - 3);

  // --------------------------------------------------------------------------
  // CRC matrices
  // --------------------------------------------------------------------------
  // A word shorter than 4Z bits runs through the full-width matrix behind
  // leading zeros, after the register is stepped back by the zero count.
  localparam int CRC_IN_W = WORD_BITS + CRC_W;

  typedef logic [CRC_W-1:0][CRC_IN_W-1:0] crc_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_back_t;

  function automatic crc_matrix_t crc_word_matrix();
    crc_matrix_t c;
    logic [CRC_IN_W-1:0] feedback;
    for (int i = 0; i < CRC_W; i++) c[i] = CRC_IN_W'(1) << i;
    for (int n = 0; n < WORD_BITS; n++) begin
      feedback = c[CRC_W-1] ^ (CRC_IN_W'(1) << (CRC_W + n));
      for (int i = CRC_W - 1; i > 0; i--) c[i] = c[i-1] ^ (CRC_POLY[i] ? feedback : '0);
      c[0] = feedback;
    end
    return c;
  endfunction

  function automatic crc_back_t crc_back_matrix(int steps);
    crc_back_t m;
    crc_back_t t;
    for (int i = 0; i < CRC_W; i++) m[i] = 1 << i;
    for (int n = 0; n < steps; n++) begin
      for (int i = 1; i < CRC_W; i++) t[i-1] = m[i] ^ (CRC_POLY[i] ? m[0] : '0);
      t[CRC_W-1] = m[0];
      m = t;
    end
    return m;
  endfunction

  localparam crc_matrix_t CRC_WORD = crc_word_matrix();
  localparam crc_back_t CRC_BACK_TAIL = crc_back_matrix(CRC_W);
  localparam crc_back_t CRC_BACK_COL = crc_back_matrix(3 * Z);
  localparam crc_back_t CRC_BACK_COL_TAIL = crc_back_matrix(3 * Z + CRC_W);

  // --------------------------------------------------------------------------
  // Word counter
  // --------------------------------------------------------------------------
  logic                    load;
  logic                    g0_valid;
  logic   [WORD_IDX_W-1:0] g0_word;
  logic   [     POS_W-1:0] g0_pos;
  logic   [   PHASE_W-1:0] g0_phase;
  frame_t                  g0_frame;

  always_ff @(posedge clk) begin
    if (rst) begin
      load     <= 1'b0;
      g0_valid <= 1'b0;
    end else begin
      load <= frame_start;
      if (load) g0_valid <= 1'b1;
    end
    if (load) begin
      g0_word <= '0;
      g0_pos <= '0;
      g0_phase <= '0;
      g0_frame <= '{
          slot: desc_slot,
          short_rows: desc_short,
          last: desc_last,
          memory: desc_memory,
          chain_start: desc_chain_start,
          ann_valid: desc_ann_valid,
          ann_slot: desc_ann_slot,
          countdown: desc_countdown,
          blocks: desc_blocks
      };
    end else begin
      g0_word  <= g0_word + 1'b1;
      g0_phase <= (g0_phase == PHASE_W'(LAST_PHASE)) ? '0 : g0_phase + 1'b1;
      if (g0_phase == PHASE_W'(LAST_PHASE)) g0_pos <= g0_pos + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Window
  // --------------------------------------------------------------------------
  logic                     g1_valid;
  logic   [      POS_W-1:0] g1_pos;
  logic   [    PHASE_W-1:0] g1_phase;
  frame_t                   g1_frame;
  gear_t                    g1_gear;
  logic   [    OH_BITS-1:0] overhead;
  logic   [WINDOW_BITS-1:0] window;
  logic                     head_valid;
  logic                     next_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      g1_valid <= 1'b0;
    end else begin
      g1_valid <= g0_valid;
    end
    g1_pos   <= g0_pos;
    g1_phase <= g0_phase;
    g1_frame <= g0_frame;
    g1_gear  <= g0_frame.short_rows ? GEAR_R3[g0_word] : GEAR_R4[g0_word];
  end

  always_comb begin
    overhead = '0;
    overhead[AW_BITS-1:0] = g1_frame.slot ? ~ALIGN_WORD : ALIGN_WORD;
    overhead[OH_SLOT_BIT] = g1_frame.slot;
    overhead[OH_ANN_VALID_BIT] = g1_frame.ann_valid;
    overhead[OH_ANN_SLOT_BIT] = g1_frame.ann_slot;
    overhead[OH_COUNT_LSB+:OH_COUNT_W] = g1_frame.countdown;
    overhead[OH_LAST_BIT] = g1_frame.last;
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      overhead[OH_MAP_LSB+b] = BLOCK_IDX_W'(b) < g1_frame.blocks;
    end
  end

  assign head_valid = g1_gear.block < g1_frame.blocks;
  assign next_valid = g1_gear.block + 1'b1 < g1_frame.blocks;
  assign window = {
    next_valid ? next : '0, head_valid ? head : '0, (g1_gear.block == '0) ? overhead : '0
  };
  assign pop = g1_valid && g1_gear.pop && head_valid;
  assign need_head = g1_valid && g1_gear.need_head && head_valid;
  assign need_next = g1_valid && g1_gear.need_next && next_valid;

  // --------------------------------------------------------------------------
  // Column masks
  // --------------------------------------------------------------------------
  logic                 g2_valid;
  logic [    POS_W-1:0] g2_pos;
  logic [  PHASE_W-1:0] g2_phase;
  logic                 g2_slot;
  logic                 g2_short;
  logic                 g2_last;
  logic                 g2_chain_start;
  logic [WORD_BITS-1:0] g2_data;
  logic                 term;
  logic                 crc_first;
  logic                 crc_final;
  logic                 crc_update;

  // Termination and CRC places of the frame's memory M
  logic [    POS_W-1:0] g1_term_pos;
  logic [    POS_W-1:0] g1_crc_first_pos;
  logic [    POS_W-1:0] g1_crc_last_pos;
  logic [  PHASE_W-1:0] g1_crc_last_phase;
  logic                 g1_crc_word;

  assign g1_term_pos = term_first_pos(g1_frame.memory);
  assign g1_crc_first_pos = crc_first_pos(g1_frame.memory);
  assign g1_crc_last_pos = crc_last_pos(g1_frame.memory);
  assign g1_crc_last_phase = PHASE_W'(g1_frame.short_rows ? LAST_PHASE : LAST_PHASE - 1);
  assign g1_crc_word = g1_pos >= g1_crc_first_pos && g1_pos <= g1_crc_last_pos &&
      (g1_phase != PHASE_W'(LAST_PHASE) || g1_frame.short_rows);

  always_ff @(posedge clk) begin
    if (rst) begin
      g2_valid <= 1'b0;
    end else begin
      g2_valid <= g1_valid;
    end
    g2_pos         <= g1_pos;
    g2_phase       <= g1_phase;
    g2_slot        <= g1_frame.slot;
    g2_short       <= g1_frame.short_rows;
    g2_last        <= g1_frame.last;
    term           <= g1_frame.last && g1_pos >= g1_term_pos;
    crc_first      <= g1_pos == g1_crc_first_pos && g1_phase == '0;
    crc_final      <= g1_pos == g1_crc_last_pos && g1_phase == g1_crc_last_phase;
    crc_update     <= g1_crc_word;
    g2_chain_start <= g1_frame.chain_start;
    g2_data        <= WORD_BITS'(window >> g1_gear.offset);
  end

  logic [WORD_BITS-1:0] info;

  always_comb begin
    for (int col = 0; col < GROUP_COLS; col++) begin
      logic info_col;
      if (g2_phase != PHASE_W'(LAST_PHASE)) info_col = 1'b1;
      else info_col = g2_short && col == 0;
      info[col*Z+:Z] = (info_col && !term) ? g2_data[col*Z+:Z] : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Last-frame CRC
  // --------------------------------------------------------------------------
  logic                 crc_column;
  logic [    CRC_W-1:0] crc_q;
  logic [    CRC_W-1:0] crc_base;
  logic [    CRC_W-1:0] crc_pre;
  logic [    CRC_W-1:0] crc_next;
  logic [WORD_BITS-1:0] crc_data;
  logic [WORD_BITS-1:0] coded_in;

  assign crc_column = g2_short && g2_phase == PHASE_W'(LAST_PHASE);
  assign crc_base   = crc_first ? CRC_INIT : crc_q;

  always_comb begin
    crc_pre  = crc_base;
    crc_data = info;
    if (crc_column && crc_final) begin
      for (int i = 0; i < CRC_W; i++) crc_pre[i] = ^(CRC_BACK_COL_TAIL[i] & crc_base);
      crc_data = info << (3 * Z + CRC_W);
    end else if (crc_column) begin
      for (int i = 0; i < CRC_W; i++) crc_pre[i] = ^(CRC_BACK_COL[i] & crc_base);
      crc_data = info << (3 * Z);
    end else if (crc_final) begin
      for (int i = 0; i < CRC_W; i++) crc_pre[i] = ^(CRC_BACK_TAIL[i] & crc_base);
      crc_data = info << CRC_W;
    end
    for (int i = 0; i < CRC_W; i++) crc_next[i] = ^(CRC_WORD[i] &{crc_data, crc_pre});
  end

  always_ff @(posedge clk) begin
    if (g2_valid && crc_update) crc_q <= crc_next;
  end

  // The CRC fills the last 32 information bits of position 11-M, first bit
  // C[31].
  always_comb begin
    coded_in = info;
    if (g2_last && crc_final) begin
      for (int i = 0; i < CRC_W; i++) begin
        if (g2_short) coded_in[Z-CRC_W+i] = crc_next[CRC_W-1-i];
        else coded_in[WORD_BITS-CRC_W+i] = crc_next[CRC_W-1-i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // To the encoder
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      to_enc.valid <= 1'b0;
    end else begin
      to_enc.valid <= g2_valid;
    end
    to_enc.data        <= coded_in;
    to_enc.phase       <= g2_phase;
    to_enc.pos         <= g2_pos;
    to_enc.slot        <= g2_slot;
    to_enc.chain_start <= g2_chain_start && g2_pos == '0;
    to_enc.term        <= term;
  end

endmodule
