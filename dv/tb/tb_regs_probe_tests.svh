// ============================================================================
// tb_regs_probe_tests.svh : randomized probes of loads, slot use and arms
// ============================================================================

// ============================================================================
// Register limits
// ============================================================================
localparam int PROBE_LOAD_CYCLES = 30;
localparam int PROBE_LEAD_MIN = 8;
localparam int PROBE_LEAD_MAX = 15;
localparam int PROBE_CHAIN_M2 = 20;
localparam int PROBE_CHAIN_M3 = 28;
localparam int PROBE_EDGES_MAX = 80;
localparam int PROBE_MATS = 4;
localparam int PROBE_ROWS_MAX = 4;
localparam int PROBE_COLS = 24;
localparam int PROBE_WORDS = 2 + PROBE_MATS * PROBE_ROWS_MAX * PROBE_COLS;
localparam int PROBE_ROWS_WORD = 0;
localparam int PROBE_MEMORY_WORD = 1;
localparam logic [15:0] PROBE_MEMORY_OFFSET = 16'h0004;
localparam logic [15:0] PROBE_ENTRY_OFFSET = 16'h0400;
localparam logic [15:0] PROBE_ENTRY_END = 16'h0A00;
localparam logic [31:0] PROBE_ROWS_MASK = 32'h0000_0007;
localparam logic [31:0] PROBE_MEMORY_MASK = 32'h0000_0003;
localparam logic [31:0] PROBE_ENTRY_MASK = 32'h0001_00FF;
localparam int PROBE_NZ_BIT = 16;

// Load causes
localparam int PROBE_LEGAL = 0;
localparam int PROBE_ROWS = 1;
localparam int PROBE_DEGREE = 2;
localparam int PROBE_EDGES = 3;
localparam int PROBE_PARITY = 4;
localparam int PROBE_SHIFT = 5;
localparam int PROBE_MEMORY = 6;

// Error bits
localparam int PROBE_ERR_SLOT_IN_USE = 0;
localparam int PROBE_ERR_PROF_ILLEGAL = 1;
localparam int PROBE_ERR_ARM_REFUSED = 2;
localparam int PROBE_ERR_ADDR = 7;

// Model profile that holds each drawn image for the cross-check
localparam int PROBE_MODEL_PROF = 5;

// ============================================================================
// Slot images
// ============================================================================
// Word 0 is ROWS, word 1 MEMORY and word 2 + n ENTRY[n], each as last
// written, unused bits included.
logic [31:0] probe_image      [2][PROBE_WORDS];
logic [31:0] probe_next       [PROBE_WORDS];
bit          probe_valid      [2];
int          probe_cause_seen [2];
bit          probe_cause_known[2];
logic [31:0] probe_err = '0;

int unsigned probe_loads = 0;
int unsigned probe_cause_count[7];
int unsigned probe_refused = 0;
int unsigned probe_model_differ = 0;

function automatic int probe_index(int m, int j, int c);
  return 2 + (PROBE_ROWS_MAX * m + j) * PROBE_COLS + c;
endfunction

function automatic logic [15:0] probe_addr(int slot, int index);
  if (index == PROBE_ROWS_WORD) return apb.slot_base(slot);
  if (index == PROBE_MEMORY_WORD) return apb.slot_base(slot) + PROBE_MEMORY_OFFSET;
  return apb.slot_base(slot) + PROBE_ENTRY_OFFSET + 16'(4 * (index - 2));
endfunction

function automatic logic [31:0] probe_mask(int index);
  if (index == PROBE_ROWS_WORD) return PROBE_ROWS_MASK;
  if (index == PROBE_MEMORY_WORD) return PROBE_MEMORY_MASK;
  return PROBE_ENTRY_MASK;
endfunction

function automatic logic [31:0] probe_byte_mask(logic [3:0] strobe);
  logic [31:0] mask;
  for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
  return mask;
endfunction

// ============================================================================
// Load rules, in the order of the causes
// ============================================================================
function automatic int probe_cause(logic [31:0] image[PROBE_WORDS], int z);
  int rows;
  int memory;
  int edges = 0;
  int info;

  rows   = int'(image[PROBE_ROWS_WORD] & PROBE_ROWS_MASK);
  memory = int'(image[PROBE_MEMORY_WORD] & PROBE_MEMORY_MASK);

  // Rows
  if (rows != 3 && rows != 4) return PROBE_ROWS;

  // Memory, and B3 under memory 2
  if (memory != 2 && memory != 3) return PROBE_MEMORY;
  if (memory == 2)
    for (int j = 0; j < rows; j++)
      for (int c = 0; c < PROBE_COLS; c++)
        if (image[probe_index(3, j, c)][PROBE_NZ_BIT]) return PROBE_MEMORY;

  // Column degree
  for (int c = 0; c < PROBE_COLS; c++) begin
    int degree = 0;
    for (int m = 0; m < PROBE_MATS; m++)
      for (int j = 0; j < rows; j++) degree += int'(image[probe_index(m, j, c)][PROBE_NZ_BIT]);
    if (degree < 3 || degree > 4) return PROBE_DEGREE;
    edges += degree;
  end

  // Edge count
  if (edges > PROBE_EDGES_MAX) return PROBE_EDGES;

  // Bidiagonal parity part of B0
  info = PROBE_COLS - rows;
  for (int j = 0; j < rows; j++)
    for (int c = info; c < PROBE_COLS; c++) begin
      bit wanted;
      wanted = (j == c - info) || (j == c - info + 1);
      if (image[probe_index(0, j, c)][PROBE_NZ_BIT] != wanted) return PROBE_PARITY;
    end

  // Shifts
  for (int m = 0; m < PROBE_MATS; m++)
    for (int j = 0; j < rows; j++)
      for (int c = 0; c < PROBE_COLS; c++)
        if (image[probe_index(m, j, c)][PROBE_NZ_BIT] &&
            int'(image[probe_index(m, j, c)][7:0]) >= z)
          return PROBE_SHIFT;

  return PROBE_LEGAL;
endfunction

// The model's cause of the same fields
function automatic int probe_model_cause(logic [31:0] image[PROBE_WORDS]);
  scw_dpi_prof_clear(PROBE_MODEL_PROF, int'(image[PROBE_ROWS_WORD] & PROBE_ROWS_MASK));
  scw_dpi_prof_set_memory(PROBE_MODEL_PROF, int'(image[PROBE_MEMORY_WORD] & PROBE_MEMORY_MASK));
  for (int m = 0; m < PROBE_MATS; m++)
    for (int j = 0; j < PROBE_ROWS_MAX; j++)
      for (int c = 0; c < PROBE_COLS; c++) begin
        logic [31:0] word;
        word = image[probe_index(m, j, c)];
        scw_dpi_prof_set(PROBE_MODEL_PROF, m, j, c, int'(word[PROBE_NZ_BIT]), int'(word[7:0]));
      end
  return scw_dpi_prof_cause(PROBE_MODEL_PROF, Z);
endfunction

// ============================================================================
// Profile drawing
// ============================================================================
function automatic void probe_take_reference(int id);
  probe_next[PROBE_ROWS_WORD]   = 32'(scw_dpi_prof_rows(id));
  probe_next[PROBE_MEMORY_WORD] = 32'(scw_dpi_prof_memory(id));
  for (int m = 0; m < PROBE_MATS; m++)
    for (int j = 0; j < PROBE_ROWS_MAX; j++)
      for (int c = 0; c < PROBE_COLS; c++)
        probe_next[probe_index(m, j, c)] = 32'(tb_prof_entry(id, m, j, c));
endfunction

function automatic int probe_rows_now();
  int rows;
  rows = int'(probe_next[PROBE_ROWS_WORD] & PROBE_ROWS_MASK);
  return (rows == 3 || rows == 4) ? rows : PROBE_ROWS_MAX;
endfunction

function automatic bit probe_nz(int m, int j, int c);
  return probe_next[probe_index(m, j, c)][PROBE_NZ_BIT];
endfunction

function automatic void probe_set(int m, int j, int c, bit nz, int shift);
  logic [31:0] word;
  word = probe_next[probe_index(m, j, c)];
  word[PROBE_NZ_BIT] = nz;
  word[7:0] = 8'(shift);
  probe_next[probe_index(m, j, c)] = word;
endfunction

function automatic int probe_degree(int c);
  int degree = 0;
  for (int m = 0; m < PROBE_MATS; m++)
    for (int j = 0; j < probe_rows_now(); j++) degree += int'(probe_nz(m, j, c));
  return degree;
endfunction

function automatic int probe_memory_now();
  return int'(probe_next[PROBE_MEMORY_WORD] & PROBE_MEMORY_MASK);
endfunction

// Junk in the bits of a word that hold no field
function automatic logic [31:0] probe_junk(int index);
  logic [31:0] junk;
  junk = {random_below(32'h10000), random_below(32'h10000)};
  return junk & ~probe_mask(index);
endfunction

// An entry in rows 0 to R-1 with the given flag, or -1
function automatic int probe_pick_entry(bit nz, int m_low, int m_high);
  int rows = probe_rows_now();
  int start;
  int span;
  span  = (m_high - m_low + 1) * rows * PROBE_COLS;
  start = int'(random_below(32'(span)));
  for (int step = 0; step < span; step++) begin
    int n, m, j, c;
    n = (start + step) % span;
    m = m_low + n / (rows * PROBE_COLS);
    j = (n / PROBE_COLS) % rows;
    c = n % PROBE_COLS;
    if (probe_nz(m, j, c) == nz) return probe_index(m, j, c);
  end
  return -1;
endfunction

typedef enum int {
  PROBE_MUT_ROWS,
  PROBE_MUT_SWAP_ROWS,
  PROBE_MUT_MEMORY,
  PROBE_MUT_DROP,
  PROBE_MUT_ADD,
  PROBE_MUT_BAD_SHIFT,
  PROBE_MUT_EDGE_SHIFT,
  PROBE_MUT_PARITY,
  PROBE_MUT_EXTRA_EDGE,
  PROBE_MUT_IGNORED,
  PROBE_MUT_COUNT
} probe_mutation_t;

string probe_mutation_name[PROBE_MUT_COUNT] = '{
    "rows",
    "swap rows",
    "memory",
    "drop",
    "add",
    "bad shift",
    "edge shift",
    "parity",
    "extra edge",
    "ignored"
};

int unsigned probe_mutations[PROBE_MUT_COUNT];

// Bits that no rule may read: zero entries with any shift, row 3 when R is
// 3, and the unused bits of every word
function automatic void probe_ignored_change();
  int rows = probe_rows_now();
  repeat (1 + random_below(6)) begin
    int index;
    case (random_below(3))
      0: begin
        index = probe_pick_entry(0, 0, PROBE_MATS - 1);
        if (index >= 0) probe_next[index][7:0] = 8'(random_below(256));
      end
      1: begin
        if (rows == 3) begin
          int m, c;
          m = int'(random_below(PROBE_MATS));
          c = int'(random_below(PROBE_COLS));
          probe_next[probe_index(m, 3, c)] = {random_below(32'h10000), random_below(32'h10000)};
        end
      end
      default: begin
        index = int'(random_below(PROBE_WORDS));
        probe_next[index] = (probe_next[index] & probe_mask(index)) | probe_junk(index);
      end
    endcase
  end
endfunction

function automatic void probe_mutate(probe_mutation_t kind);
  int rows = probe_rows_now();
  int index;
  probe_mutations[kind]++;
  case (kind)
    PROBE_MUT_ROWS:
    probe_next[PROBE_ROWS_WORD] = 32'(random_below(8)) | probe_junk(PROBE_ROWS_WORD);
    PROBE_MUT_SWAP_ROWS:
    probe_next[PROBE_ROWS_WORD] = 32'(rows == 3 ? 4 : 3) | probe_junk(PROBE_ROWS_WORD);
    PROBE_MUT_MEMORY:
    probe_next[PROBE_MEMORY_WORD] = 32'(random_below(4)) | probe_junk(PROBE_MEMORY_WORD);
    PROBE_MUT_DROP: begin
      index = probe_pick_entry(1, 0, PROBE_MATS - 1);
      if (index >= 0) probe_next[index][PROBE_NZ_BIT] = 1'b0;
    end
    PROBE_MUT_ADD: begin
      index = probe_pick_entry(0, 0, PROBE_MATS - 1);
      if (index >= 0) begin
        probe_next[index][PROBE_NZ_BIT] = 1'b1;
        probe_next[index][7:0] = 8'(random_below(32'(Z)));
      end
    end
    PROBE_MUT_BAD_SHIFT: begin
      index = probe_pick_entry(1, 0, PROBE_MATS - 1);
      if (index >= 0) probe_next[index][7:0] = 8'(Z + int'(random_below(32'(256 - Z))));
    end
    PROBE_MUT_EDGE_SHIFT: begin
      // Z - 1 is legal, Z is not
      index = probe_pick_entry(1, 0, PROBE_MATS - 1);
      if (index >= 0) probe_next[index][7:0] = 8'(Z - 1 + int'(random_below(2)));
    end
    PROBE_MUT_PARITY: begin
      // Move one entry of a B0 parity column to a free row of the same
      // column, so that the column degree and the edge count stay as they
      // were and the parity rule is the first to fail
      int c, from, to, start;
      c = PROBE_COLS - rows + int'(random_below(32'(rows)));
      from = -1;
      to = -1;
      start = int'(random_below(32'(rows)));
      for (int step = 0; step < rows; step++) begin
        int j = (start + step) % rows;
        if (probe_nz(0, j, c) && from < 0) from = j;
        if (!probe_nz(0, j, c) && to < 0) to = j;
      end
      if (from >= 0 && to >= 0) begin
        probe_set(0, to, c, 1, int'(random_below(32'(Z))));
        probe_set(0, from, c, 0, 0);
      end
    end
    PROBE_MUT_EXTRA_EDGE: begin
      // One more entry in a column of degree 3, away from the B0 parity
      // part and within the memory, so that only the edge count can fail
      int memory = probe_memory_now() == 3 ? 3 : 2;
      int start = int'(random_below(PROBE_COLS));
      for (int step = 0; step < PROBE_COLS; step++) begin
        int c;
        bit placed = 0;
        c = (start + step) % PROBE_COLS;
        if (probe_degree(c) != 3) continue;
        for (int m = 1; m <= memory && !placed; m++)
          for (int j = 0; j < rows && !placed; j++)
            if (!probe_nz(m, j, c)) begin
              probe_set(m, j, c, 1, int'(random_below(32'(Z))));
              placed = 1;
            end
        if (placed) break;
      end
    end
    default: probe_ignored_change();
  endcase
endfunction

// Draws the next image: a reference profile or, to keep the writes few, the
// slot's own image, then some changes that no rule reads and up to three
// that may break a rule. Directed images come first.
function automatic string probe_draw(int round, int slot);
  string what;
  if (random_chance(30)) probe_take_reference(int'(random_below(4)));
  else probe_next = probe_image[slot];
  what = "";
  case (round)
    0: begin
      // Memory 2, R = 3, B3 entries in row 3 only
      probe_take_reference(PROF_7_8);
      for (int c = 0; c < PROBE_COLS; c += 5) probe_set(3, 3, c, 1, 255);
      what = "R 3 memory 2 with B3 entries in row 3";
    end
    1: begin
      probe_take_reference(PROF_5_6);
      probe_next[PROBE_MEMORY_WORD] = 32'hFFFF_FFFF;
      what = "memory-2 profile under a MEMORY word of all ones";
    end
    2: begin
      probe_take_reference(PROF_7_8_M3);
      probe_next[PROBE_ROWS_WORD] = 32'h8000_000B;
      probe_next[PROBE_MEMORY_WORD] = 32'h0000_0006;
      what = "ROWS word 0x8000000B and MEMORY word 6";
    end
    3: begin
      probe_take_reference(PROF_5_6_M3);
      probe_next[PROBE_MEMORY_WORD] = 32'h0000_0001;
      probe_mutate(PROBE_MUT_DROP);
      probe_mutate(PROBE_MUT_BAD_SHIFT);
      what = "memory 1 with a degree and a shift fault";
    end
    4: begin
      probe_take_reference(PROF_5_6);
      probe_mutate(PROBE_MUT_EXTRA_EDGE);
      what = "81 entries";
    end
    5: begin
      probe_take_reference(PROF_5_6_M3);
      probe_mutate(PROBE_MUT_EXTRA_EDGE);
      probe_mutate(PROBE_MUT_PARITY);
      probe_mutate(PROBE_MUT_BAD_SHIFT);
      what = "memory 3 with edge count, parity and shift faults";
    end
    6: begin
      probe_take_reference(PROF_7_8_M3);
      probe_mutate(PROBE_MUT_PARITY);
      probe_mutate(PROBE_MUT_BAD_SHIFT);
      what = "memory 3 with parity and shift faults";
    end
    7: begin
      probe_take_reference(PROF_7_8);
      probe_next[PROBE_MEMORY_WORD] = 32'd3;
      what = "memory 3 with B3 empty";
    end
    8: begin
      probe_take_reference(PROF_7_8_M3);
      probe_next[PROBE_MEMORY_WORD] = 32'd2;
      probe_mutate(PROBE_MUT_PARITY);
      what = "memory 2 with B3 entries and a parity fault";
    end
    9: begin
      probe_take_reference(PROF_5_6_M3);
      for (int m = 0; m < PROBE_MATS; m++)
        for (int j = 0; j < PROBE_ROWS_MAX; j++)
          for (int c = 0; c < PROBE_COLS; c++)
            if (!probe_nz(m, j, c)) probe_next[probe_index(m, j, c)] = 32'hFFFE_FFFF;
      what = "every zero entry with all bits but the flag set";
    end
    10: begin
      probe_take_reference(PROF_5_6_M3);
      probe_next[PROBE_ROWS_WORD] = 32'd2;
      probe_next[PROBE_MEMORY_WORD] = 32'd0;
      what = "rows 2 and memory 0";
    end
    11: begin
      probe_take_reference(PROF_7_8_M3);
      probe_mutate(PROBE_MUT_DROP);
      probe_mutate(PROBE_MUT_DROP);
      probe_mutate(PROBE_MUT_BAD_SHIFT);
      what = "memory 3 with two entries dropped and a bad shift";
    end
    12: begin
      probe_take_reference(PROF_7_8);
      probe_set(3, 3, 0, 1, 255);
      probe_mutate(PROBE_MUT_EDGE_SHIFT);
      probe_mutate(PROBE_MUT_BAD_SHIFT);
      what = "memory 2 with a shift fault";
    end
    default: begin
      int changes;
      probe_ignored_change();
      changes = random_chance(25) ? 0 : 1 + int'(random_below(3));
      for (int i = 0; i < changes; i++) begin
        probe_mutation_t kind;
        kind = probe_mutation_t'(random_below(PROBE_MUT_COUNT));
        probe_mutate(kind);
        what = {what, i == 0 ? "" : ", ", probe_mutation_name[kind]};
      end
      if (changes == 0) what = "reference with ignored bits";
    end
  endcase
  return what;
endfunction

// ============================================================================
// Slot access
// ============================================================================
// Accepted write of one word, now and then split over two strobe sets of
// which either may be empty
task automatic probe_write_word(int slot, int index, logic [31:0] value);
  bit          err;
  logic [ 3:0] strobe;
  logic [31:0] noise;
  logic [31:0] mask;
  if (random_chance(15)) begin
    strobe = 4'(random_below(16));
    for (int part = 0; part < 2; part++) begin
      logic [3:0] lanes;
      lanes = part == 0 ? strobe : ~strobe;
      mask  = probe_byte_mask(lanes);
      noise = {random_below(32'h10000), random_below(32'h10000)};
      apb.apb_write(probe_addr(slot, index), (value & mask) | (noise & ~mask), err, lanes);
      if (err) fail($sformatf("slot %0d write to 0x%04h with strobes %b refused", slot,
                              probe_addr(slot, index), lanes));
      else begin
        probe_image[slot][index] = (probe_image[slot][index] & ~mask) | (value & mask);
        probe_valid[slot] = 0;
        probe_cause_known[slot] = 0;
      end
    end
  end else begin
    apb.apb_write(probe_addr(slot, index), value, err);
    if (err) fail($sformatf("slot %0d write to 0x%04h refused", slot, probe_addr(slot, index)));
    else begin
      probe_image[slot][index] = value;
      probe_valid[slot] = 0;
      probe_cause_known[slot] = 0;
    end
  end
endtask

// Writes the words of probe_next that differ from the slot, in random order
task automatic probe_write_image(int slot, bit whole);
  int order[$];
  for (int i = 0; i < PROBE_WORDS; i++)
    if (whole || probe_next[i] !== probe_image[slot][i]) order.push_back(i);
  for (int i = order.size() - 1; i > 0; i--) begin
    int other, keep;
    other = int'(random_below(32'(i + 1)));
    keep = order[i];
    order[i] = order[other];
    order[other] = keep;
  end
  foreach (order[i]) probe_write_word(slot, order[i], probe_next[order[i]]);
endtask

task automatic probe_read_word(int slot, int index, string what);
  logic [31:0] data;
  bit          err;
  apb.apb_read(probe_addr(slot, index), data, err);
  if (err) fail($sformatf("read of slot %0d word 0x%04h refused %s", slot, probe_addr(slot, index),
                          what));
  else if (data !== (probe_image[slot][index] & probe_mask(index)))
    fail($sformatf("slot %0d word 0x%04h reads 0x%08h, written 0x%08h %s", slot,
                   probe_addr(slot, index), data, probe_image[slot][index], what));
endtask

// PROF_STATUS against the expected valid bits and causes. loading is the
// slot of a load whose command had its setup in load_setup, or -1.
task automatic probe_check_prof_status(logic [31:0] data, longint unsigned setup, int loading,
                                       longint unsigned load_setup, int load_cause);
  bit busy;
  bit valid[2];
  busy = loading >= 0 && setup > load_setup && setup <= load_setup + PROBE_LOAD_CYCLES;
  valid = probe_valid;
  if (loading >= 0 && setup > load_setup)
    valid[loading] = setup > load_setup + PROBE_LOAD_CYCLES && load_cause == PROBE_LEGAL;
  if (data[PST_BUSY] !== busy)
    fail($sformatf("PROF_STATUS read with setup %0d shows BUSY %0d, load setup %0d", setup,
                   data[PST_BUSY], load_setup));
  for (int slot = 0; slot < 2; slot++) begin
    int cause;
    cause = int'(data[PST_CAUSE0+4*slot+:4]);
    if (data[PST_VALID+slot] !== valid[slot])
      fail($sformatf("PROF_STATUS read with setup %0d shows slot %0d valid %0d, expected %0d%s",
                     setup, slot, data[PST_VALID+slot], valid[slot],
                     slot == loading ? $sformatf(" (load setup %0d)", load_setup) : ""));
    if (slot == loading && setup > load_setup + PROBE_LOAD_CYCLES) begin
      if (cause != load_cause)
        fail($sformatf("slot %0d load reports cause %0d, the specification %0d", slot, cause,
                       load_cause));
    end else if (slot != loading && probe_cause_known[slot] && cause != probe_cause_seen[slot])
      fail($sformatf("slot %0d cause changed to %0d, was %0d", slot, cause,
                     probe_cause_seen[slot]));
  end
endtask

task automatic probe_check_err(logic [31:0] data, longint unsigned setup, int loading,
                               longint unsigned load_setup, int load_cause,
                               bit illegal_cleared = 0);
  logic [31:0] expected;
  expected = probe_err;
  if (loading >= 0 && setup > load_setup + PROBE_LOAD_CYCLES && load_cause != PROBE_LEGAL &&
      !illegal_cleared)
    expected[PROBE_ERR_PROF_ILLEGAL] = 1'b1;
  if (data[9:0] !== expected[9:0])
    fail($sformatf("ERR read with setup %0d is 0x%03h, expected 0x%03h (load setup %0d)", setup,
                   data[9:0], expected[9:0], load_setup));
endtask

task automatic probe_clear_err();
  apb.write_ok(REG_ERR, 32'h3FF);
  probe_err = '0;
endtask

// A write that a running load must refuse: a slot word of either slot, or a
// load command
task automatic probe_refused_write(string what);
  bit          err;
  logic [15:0] addr;
  logic [31:0] data;
  int          slot;
  slot = int'(random_below(2));
  data = {random_below(32'h10000), random_below(32'h10000)};
  if (random_chance(20)) begin
    addr = REG_PROF_CMD;
    data = 32'((1 << PCMD_LOAD) | slot);
  end else begin
    addr = probe_addr(slot, int'(random_below(PROBE_WORDS)));
  end
  apb.apb_write(addr, data, err);
  probe_refused++;
  if (!err) fail($sformatf("write of 0x%08h to 0x%04h accepted %s", data, addr, what));
  probe_err[PROBE_ERR_SLOT_IN_USE] = 1'b1;
endtask

// ============================================================================
// One load with its busy window
// ============================================================================
// The command is followed by reads of PROF_STATUS, ERR and slot words and by
// refused writes, each judged by its setup cycle, until three cycles after
// BUSY ends. Now and then a write to the other slot is placed with its setup
// in the last busy cycle or the one after, or a clear of ERR.PROF_ILLEGAL
// with its access in the cycle before, in or after the cycle that sets it.
task automatic probe_run_load(int slot, int expected);
  bit              err;
  logic [31:0]     data;
  longint unsigned load_setup;
  longint unsigned busy_end;
  int              edge_case;
  bit              illegal_cleared = 0;

  apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | slot), err);
  if (err) begin
    fail($sformatf("load command of free slot %0d refused", slot));
    return;
  end
  load_setup = cycle - 1;
  busy_end   = load_setup + PROBE_LOAD_CYCLES;
  probe_valid[slot] = 0;
  probe_cause_known[slot] = 0;
  edge_case = random_chance(60) ? int'(random_below(5)) : -1;

  // Inside the busy window
  while (cycle + 5 < busy_end) begin
    int draw;
    draw = int'(random_below(100));
    if (draw < 35) begin
      apb.read_ok(REG_PROF_STATUS, data);
      probe_check_prof_status(data, cycle - 1, slot, load_setup, expected);
    end else if (draw < 55) begin
      apb.read_ok(REG_ERR, data);
      probe_check_err(data, cycle - 1, slot, load_setup, expected, illegal_cleared);
    end else if (draw < 70) begin
      int other;
      other = int'(random_below(2));
      probe_read_word(other, int'(random_below(PROBE_WORDS)), "during a load");
    end else if (draw < 85) begin
      probe_refused_write("during a load");
    end else if (draw < 90) begin
      // A load command with partial strobes, or a command without LOAD, is
      // no load and ends without an error
      if (random_chance(50)) begin
        apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | (1 - slot)), err,
                      random_chance(50) ? 4'b0001 : 4'b1110);
        if (err) fail("load command with partial strobes refused during a load");
      end else begin
        apb.apb_write(REG_PROF_CMD, 32'(1 - slot), err);
        if (err) fail("PROF_CMD write without LOAD refused during a load");
      end
    end else begin
      wait_cycles(1);
    end
  end

  // Write to the other slot with its setup at the last busy cycle or the next
  if (edge_case >= 2) begin
    longint unsigned access;
    access = busy_end + longint'(edge_case) - 3;
    write_at(access, REG_ERR, 32'(1 << PROBE_ERR_PROF_ILLEGAL), err);
    if (err) fail("ERR write refused");
    illegal_cleared = access > busy_end;
  end else if (edge_case >= 0) begin
    int          other;
    int          index;
    longint unsigned setup;
    other = 1 - slot;
    index = int'(random_below(PROBE_WORDS));
    setup = busy_end + longint'(edge_case);
    write_at(setup + 1, probe_addr(other, index), probe_image[other][index], err);
    if (edge_case == 0) begin
      probe_refused++;
      if (!err) fail($sformatf("slot %0d write with setup in the last busy cycle %0d accepted",
                               other, setup));
      probe_err[PROBE_ERR_SLOT_IN_USE] = 1'b1;
    end else begin
      if (err) fail($sformatf("slot %0d write with setup %0d, after BUSY, refused", other, setup));
      probe_valid[other] = 0;
      probe_cause_known[other] = 0;
    end
  end

  // Around and after the end of the window
  while (cycle < busy_end + 4) begin
    if (random_chance(50)) begin
      apb.read_ok(REG_PROF_STATUS, data);
      probe_check_prof_status(data, cycle - 1, slot, load_setup, expected);
    end else begin
      apb.read_ok(REG_ERR, data);
      probe_check_err(data, cycle - 1, slot, load_setup, expected, illegal_cleared);
    end
    if (random_chance(30)) wait_cycles(1);
  end
  apb.read_ok(REG_PROF_STATUS, data);
  probe_check_prof_status(data, cycle - 1, slot, load_setup, expected);
  apb.read_ok(REG_ERR, data);
  probe_check_err(data, cycle - 1, slot, load_setup, expected, illegal_cleared);

  probe_valid[slot] = expected == PROBE_LEGAL;
  probe_cause_seen[slot] = expected;
  probe_cause_known[slot] = 1;
  if (expected != PROBE_LEGAL && !illegal_cleared) probe_err[PROBE_ERR_PROF_ILLEGAL] = 1'b1;
  probe_loads++;
  probe_cause_count[expected]++;
endtask

// An unlisted address inside a slot window ends with pslverr, sets ERR.ADDR
// and changes no valid bit
task automatic probe_unlisted_in_window();
  bit          err;
  logic [31:0] data;
  logic [15:0] offset;
  int          slot;
  slot = int'(random_below(2));
  if (random_chance(50)) offset = 16'h0008 + 16'(4 * random_below(32'(16'h03F8 / 4)));
  else offset = PROBE_ENTRY_END + 16'(4 * random_below(32'((16'h1000 - PROBE_ENTRY_END) / 4)));
  if (random_chance(50)) begin
    apb.apb_write(apb.slot_base(slot) + offset, 32'hFFFF_FFFF, err);
    if (!err) fail($sformatf("write to unlisted slot %0d offset 0x%03h accepted", slot, offset));
  end else begin
    apb.apb_read(apb.slot_base(slot) + offset, data, err);
    if (!err) fail($sformatf("read of unlisted slot %0d offset 0x%03h accepted", slot, offset));
  end
  probe_err[PROBE_ERR_ADDR] = 1'b1;
  apb.read_ok(REG_PROF_STATUS, data);
  probe_check_prof_status(data, cycle - 1, -1, 0, 0);
  apb.read_ok(REG_ERR, data);
  probe_check_err(data, cycle - 1, -1, 0, 0);
  probe_clear_err();
endtask

// ============================================================================
// regs_probe_load
// ============================================================================
// Random legal and illegal profiles over B0 to B3 and the memory field are
// written in random order, with random strobes and junk in unused bits, and
// loaded. The cause comes from the load rules and is checked against the
// model too. Every PROF_STATUS and ERR read in and around the busy window is
// judged by its setup cycle, and writes during a load must be refused.
task automatic test_regs_probe_load();
  int rounds = 60;
  logic [31:0] data;
  void'($value$plusargs("rounds=%d", rounds));
  random_state ^= 64'(seed) * 64'hD1B5_4A32_D192_ED03;
  void'(random_below(1));

  setup_models(-1.0, PROF_5_6);
  reset_block();

  // Reset values of both windows
  for (int slot = 0; slot < 2; slot++) begin
    for (int i = 0; i < PROBE_WORDS; i++)
      probe_image[slot][i] = i == PROBE_MEMORY_WORD ? 32'd2 : 32'd0;
    probe_valid[slot] = 0;
    probe_cause_seen[slot] = PROBE_LEGAL;
    probe_cause_known[slot] = 1;
  end
  for (int i = 0; i < PROBE_WORDS; i++) probe_read_word(0, i, "after reset");
  probe_read_word(1, PROBE_ROWS_WORD, "after reset");
  probe_read_word(1, PROBE_MEMORY_WORD, "after reset");
  repeat (48) probe_read_word(1, 2 + int'(random_below(PROBE_WORDS - 2)), "after reset");
  apb.read_ok(REG_PROF_STATUS, data);
  probe_check_prof_status(data, cycle - 1, -1, 0, 0);

  for (int round = 0; round < rounds; round++) begin
    int    slot;
    int    expected;
    int    model;
    string what;

    slot = int'(random_below(2));
    what = probe_draw(round, slot);
    expected = probe_cause(probe_next, Z);
    model = probe_model_cause(probe_next);
    if (model != expected) begin
      probe_model_differ++;
      fail($sformatf("round %0d (%s): model gives cause %0d, the load rules %0d", round, what,
                     model, expected));
    end

    if (random_chance(20)) probe_unlisted_in_window();

    // A command without LOAD changes nothing
    if (random_chance(15)) begin
      bit err;
      apb.apb_write(REG_PROF_CMD, 32'(slot), err);
      if (err) fail("PROF_CMD write without LOAD refused");
      apb.read_ok(REG_PROF_STATUS, data);
      probe_check_prof_status(data, cycle - 1, -1, 0, 0);
    end

    // A write with no strobes is accepted and still clears the valid bit
    if (probe_valid[slot] && random_chance(25)) begin
      bit err;
      int index;
      index = int'(random_below(PROBE_WORDS));
      apb.apb_write(probe_addr(slot, index), 32'hFFFF_FFFF, err, 4'b0000);
      if (err) fail($sformatf("slot %0d write with no strobes refused", slot));
      probe_valid[slot] = 0;
      probe_cause_known[slot] = 0;
      apb.read_ok(REG_PROF_STATUS, data);
      probe_check_prof_status(data, cycle - 1, -1, 0, 0);
      probe_read_word(slot, index, "after a write with no strobes");
    end

    probe_write_image(slot, random_chance(15));
    probe_clear_err();
    probe_run_load(slot, expected);
    $display("probe: round %0d slot %0d %s: cause %0d", round, slot, what, expected);

    // Read-back of the fields, all B3 entries now and then
    probe_read_word(slot, PROBE_ROWS_WORD, "after the load");
    probe_read_word(slot, PROBE_MEMORY_WORD, "after the load");
    repeat (8) probe_read_word(slot, 2 + int'(random_below(PROBE_WORDS - 2)), "after the load");
    if (random_chance(20))
      for (int j = 0; j < PROBE_ROWS_MAX; j++)
        for (int c = 0; c < PROBE_COLS; c++)
          probe_read_word(slot, probe_index(3, j, c), "after the load");
  end

  $display("probe: %0d loads, causes 0 to 6: %0d %0d %0d %0d %0d %0d %0d, %0d writes refused",
           probe_loads, probe_cause_count[0], probe_cause_count[1], probe_cause_count[2],
           probe_cause_count[3], probe_cause_count[4], probe_cause_count[5],
           probe_cause_count[6], probe_refused);
  for (int kind = 0; kind < PROBE_MUT_COUNT; kind++)
    $display("probe: change %s drawn %0d times", probe_mutation_name[kind],
             probe_mutations[kind]);
  for (int cause = 0; cause <= PROBE_MEMORY; cause++)
    if (probe_cause_count[cause] == 0 && rounds >= 13)
      fail($sformatf("no load of cause %0d drawn", cause));
  check_scoreboard(arg_prof);
endtask

// ============================================================================
// Arm rules
// ============================================================================
// TX chain as the accepted arms make it
longint unsigned probe_chain_start;
int              probe_active;
bit              probe_pending = 0;
int              probe_target;
int              probe_lead;
longint unsigned probe_taking;
longint unsigned probe_commit;
bit              probe_arm_refused = 0;
int unsigned     probe_arms = 0;
int unsigned     probe_arms_accepted = 0;
int unsigned     probe_near_limit[3];
int unsigned     probe_lead_drawn[17];
int              probe_relabels = 0;

function automatic int probe_chain_limit(int slot);
  return memory_of(slot_id[slot]) == 3 ? PROBE_CHAIN_M3 : PROBE_CHAIN_M2;
endfunction

// Commit of a pending switch at or before cycle at
function automatic void probe_follow(longint unsigned at);
  if (probe_pending && at >= probe_commit) begin
    probe_pending = 0;
    probe_active = probe_target;
    probe_chain_start = probe_commit;
  end
endfunction

function automatic int probe_chain_frames(longint unsigned at);
  longint frames;
  frames = longint'((at - probe_chain_start) / WORDS_PER_FRAME) + 1;
  return frames > 255 ? 255 : int'(frames);
endfunction

// Expected verdict of an arm with its setup in cycle at
function automatic bit probe_arm_allowed(longint unsigned at, int slot, int lead,
                                         output string reason);
  probe_follow(at);
  reason = "";
  if (!tx_running) reason = "TX path not running";
  else if (!probe_valid[slot]) reason = "slot not valid";
  else if (slot == probe_active) reason = "active slot";
  else if (probe_pending) reason = "switch pending";
  else if (lead < PROBE_LEAD_MIN || lead > PROBE_LEAD_MAX) reason = "lead out of range";
  else if (probe_chain_frames(at) + lead < probe_chain_limit(probe_active))
    reason = "chain too short";
  return reason == "";
endfunction

// Write whose access edge is at cycle target, with strobes
task automatic probe_write_at(longint unsigned target, logic [15:0] addr, logic [31:0] data,
                              logic [3:0] strobe, output bit err);
  if (cycle + 2 > target) begin
    fail($sformatf("write to 0x%04h at cycle %0d asked for after cycle %0d", addr, target, cycle));
    err = 0;
    return;
  end
  wait_for_cycle(target - 2);
  apb.apb_write(addr, data, err, strobe);
  if (cycle != target) fail($sformatf("write meant for cycle %0d came at %0d", target, cycle));
endtask

task automatic probe_read_at(longint unsigned target, logic [15:0] addr, output logic [31:0] data);
  bit err;
  wait_for_cycle(target - 2);
  apb.apb_read(addr, data, err);
  if (err) fail($sformatf("read of 0x%04h refused", addr));
  if (cycle != target) fail($sformatf("read meant for cycle %0d came at %0d", target, cycle));
endtask

typedef struct {
  longint unsigned setup;
  int              slot;
  logic [31:0]     data;
  logic [3:0]      strobe;
  string           what;
} probe_arm_t;

function automatic int probe_draw_lead();
  case (random_below(6))
    0: return PROBE_LEAD_MIN;
    1: return PROBE_LEAD_MAX;
    default: return random_range(PROBE_LEAD_MIN, PROBE_LEAD_MAX);
  endcase
endfunction

// Setup cycle in the frame of the chain in which CHAIN_FRAMES is frames,
// often on its first or last cycle
function automatic longint unsigned probe_setup_in(int frames);
  int offset;
  case (random_below(4))
    0: offset = 0;
    1: offset = WORDS_PER_FRAME - 1;
    default: offset = int'(random_below(WORDS_PER_FRAME));
  endcase
  return probe_chain_start + longint'(frames - 1) * WORDS_PER_FRAME + longint'(offset);
endfunction

function automatic probe_arm_t probe_make_arm(int frames, int slot, int lead, string what);
  probe_arm_t arm;
  arm.setup = probe_setup_in(frames);
  arm.slot = slot;
  arm.data = 32'(lead << ARM_LEAD_LSB) | 32'(slot);
  arm.strobe = 4'hF;
  arm.what = what;
  return arm;
endfunction

// One write to ARM, judged by the arm rules. The monitor of tb_top
// judges it against the transmit model as well.
task automatic probe_do_arm(probe_arm_t arm);
  bit    err;
  bit    allowed;
  int    lead;
  int    frames;
  string reason;
  if (arm.setup < cycle + 1) arm.setup = cycle + 1;
  lead = int'(arm.data[11:8]);
  allowed = probe_arm_allowed(arm.setup, arm.slot, lead, reason);
  frames = probe_chain_frames(arm.setup);
  probe_write_at(arm.setup + 1, REG_ARM, arm.data, arm.strobe, err);
  if (arm.strobe[1:0] != 2'b11) begin
    if (err) fail($sformatf("ARM with strobes %b gave pslverr", arm.strobe));
    $display("probe: arm (%s) with strobes %b at setup %0d ignored", arm.what, arm.strobe,
             arm.setup);
    return;
  end
  probe_arms++;
  if (frames + lead >= probe_chain_limit(probe_active) - 1 &&
      frames + lead <= probe_chain_limit(probe_active) + 1)
    probe_near_limit[frames+lead-probe_chain_limit(probe_active)+1]++;
  probe_lead_drawn[arm.data[12] ? 16 : lead]++;
  $display("probe: arm (%s) slot %0d word 0x%08h setup %0d, CHAIN_FRAMES %0d, limit %0d: %s%s",
           arm.what, arm.slot, arm.data, arm.setup, frames, probe_chain_limit(probe_active),
           allowed ? "accept" : "refuse, ", reason);
  if (err == allowed)
    fail($sformatf(
         "arm (%s) slot %0d word 0x%08h setup %0d: CHAIN_FRAMES %0d, active slot %0d of limit %0d, expected %s, design %s",
         arm.what,
         arm.slot,
         arm.data,
         arm.setup,
         frames,
         probe_active,
         probe_chain_limit(probe_active),
         allowed ? "accept" : "refuse",
         err ? "refuses" : "accepts"
         ));
  if (err) probe_arm_refused = 1;
  if (!err && allowed) begin
    probe_arms_accepted++;
    probe_pending = 1;
    probe_target  = arm.slot;
    probe_lead    = lead;
    probe_taking  = frame_start_after(probe_chain_start, arm.setup + 2);
    probe_commit  = probe_taking + longint'(lead) * WORDS_PER_FRAME;
  end
endtask

// The idle slot, once free, changes between a memory-2 reference and the
// same tables under memory 3, which is legal with B3 empty, so that the
// next chain has the other memory and the other limit
localparam int PROBE_RELABEL_PROF = 6;

task automatic probe_relabel(int slot);
  int          id;
  int          base;
  logic [31:0] data;
  bit          err;
  base = slot_id[slot];
  if (base == PROBE_RELABEL_PROF + slot) begin
    id = rows_of(base) == MAX_ROWS ? PROF_5_6 : PROF_7_8;
  end else if (memory_of(base) == 2) begin
    id = PROBE_RELABEL_PROF + slot;
    void'(scw_dpi_prof_reference(id, rows_of(base) == MAX_ROWS ? RATE_5_6 : RATE_7_8, Z));
    scw_dpi_prof_set_memory(id, 3);
  end else begin
    return;
  end
  wait_slot_free(slot);
  apb.write_ok(probe_addr(slot, PROBE_MEMORY_WORD), 32'(memory_of(id)));
  apb.apb_write(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | slot), err);
  if (err) fail($sformatf("load of free slot %0d refused", slot));
  do apb.read_ok(REG_PROF_STATUS, data); while (data[PST_BUSY]);
  if (!data[PST_VALID+slot] || data[PST_CAUSE0+4*slot+:4] != 4'(PROBE_LEGAL))
    fail($sformatf("slot %0d relabelled to memory %0d: PROF_STATUS 0x%08h", slot, memory_of(id),
                   data));
  slot_id[slot] = id;
  scw_dpi_tx_set_slot(tx_model, slot, id, 1);
  scw_dpi_rx_set_slot(rx_model, slot, id, 1);
  tb_synd_set_slot(slot, id);
  $display("probe: slot %0d now holds profile %0d of memory %0d at cycle %0d", slot, id,
           memory_of(id), cycle);
endtask

// Attempts in one chain, sorted by setup cycle: below the limit, bad leads,
// the active slot and partial strobes past it, the arm meant to be accepted
// at the limit or one frame past it, and arms while it is pending
task automatic probe_chain_round(int round);
  probe_arm_t arms[$];
  probe_arm_t arm;
  int         limit;
  int         target;
  probe_arm_t accepted;
  int         lead;
  int         short_lead;
  int         past;
  logic [31:0] data;

  target = 1 - probe_active;
  if (probe_relabels != 0 && random_chance(60)) probe_relabel(target);
  limit = probe_chain_limit(probe_active);

  // Arm meant to be accepted, at the limit or one frame past it
  lead = probe_draw_lead();
  past = random_chance(60) ? 0 : 1;
  accepted = probe_make_arm(limit + past - lead, target, lead,
                            past == 0 ? "at the limit" : "one frame past the limit");
  arms.push_back(accepted);
  arms.push_back(probe_make_arm(limit + past - lead + 1, target, probe_draw_lead(),
                                "while pending"));

  // One frame short, in an earlier frame than the accepted arm
  short_lead = random_range(lead - past < PROBE_LEAD_MIN ? PROBE_LEAD_MIN : lead - past,
                            PROBE_LEAD_MAX);
  arms.push_back(probe_make_arm(limit - 1 - short_lead, target, short_lead, "one frame short"));

  // Refused by lead, slot or strobes, just before the accepted arm
  for (int n = 0; n < 1 + int'(random_below(3)); n++) begin
    case (random_below(5))
      0: arm = probe_make_arm(1, target, PROBE_LEAD_MIN - 1, "lead 7");
      1: begin
        arm = probe_make_arm(1, target, 0, "lead 16");
        arm.data[12] = 1'b1;
      end
      2: arm = probe_make_arm(1, target, int'(random_below(PROBE_LEAD_MIN)), "low lead");
      3: arm = probe_make_arm(1, probe_active, PROBE_LEAD_MAX, "active slot");
      default: begin
        arm = probe_make_arm(1, target, PROBE_LEAD_MAX, "partial strobes");
        arm.strobe = random_chance(50) ? 4'b0001 : 4'b1110;
      end
    endcase
    arm.setup = accepted.setup - longint'(2 * (n + 1) + int'(random_below(3)));
    arms.push_back(arm);
  end

  arms.sort(a) with (a.setup);
  for (int i = 1; i < arms.size(); i++)
    if (arms[i].setup < arms[i-1].setup + 2) arms[i].setup = arms[i-1].setup + 2;

  probe_arm_refused = 0;
  apb.write_ok(REG_ERR, 32'(1 << PROBE_ERR_ARM_REFUSED));
  foreach (arms[i]) probe_do_arm(arms[i]);

  // ERR.ARM_REFUSED from the refused arms only
  apb.read_ok(REG_ERR, data);
  if (data[PROBE_ERR_ARM_REFUSED] != probe_arm_refused)
    fail($sformatf("ERR.ARM_REFUSED %0d after a chain of arms, expected %0d",
                   data[PROBE_ERR_ARM_REFUSED], probe_arm_refused));

  if (!probe_pending) begin
    fail($sformatf("round %0d: no arm accepted in the chain", round));
    arm_when_allowed(PROBE_LEAD_MIN, target);
    return;
  end

  // Countdown in the middle of a frame of the countdown
  begin
    longint unsigned at;
    int              frame;
    frame = int'(random_below(32'(probe_lead - 1)));
    at = probe_taking + longint'(frame) * WORDS_PER_FRAME + 2 + random_below(WORDS_PER_FRAME - 4);
    if (at > cycle + 2) begin
      probe_read_at(at + 1, REG_STATUS, data);
      if (!data[ST_TX_PENDING] || data[ST_TX_SLOT] != probe_active[0] ||
          int'(data[ST_COUNTDOWN+:4]) != probe_lead - frame)
        fail($sformatf(
             "STATUS 0x%08h at setup %0d, countdown frame %0d of lead %0d: pending 1, slot %0d and countdown %0d expected",
             data, at, frame, probe_lead, probe_active, probe_lead - frame));
    end
  end

  // Both sides of the commit
  begin
    longint unsigned commit;
    commit = probe_commit;
    probe_read_at(commit - 2 + 1, REG_STATUS, data);
    if (!data[ST_TX_PENDING] || data[ST_TX_SLOT] != probe_active[0] ||
        int'(data[ST_COUNTDOWN+:4]) != 1)
      fail($sformatf("STATUS 0x%08h two cycles before the commit at %0d", data, commit));
    probe_read_at(commit + 2 + 1, REG_STATUS, data);
    probe_follow(commit);
    if (data[ST_TX_PENDING] || data[ST_TX_SLOT] != probe_active[0] ||
        int'(data[ST_CHAIN_FRAMES+:8]) != 1 || int'(data[ST_COUNTDOWN+:4]) != 0)
      fail($sformatf("STATUS 0x%08h two cycles after the commit at %0d to slot %0d", data, commit,
                     probe_active));
  end
endtask

// ============================================================================
// regs_probe_arm
// ============================================================================
// Arms in traffic with random leads around 7, 8, 15 and 16 and chains one
// frame short of, at and one past the limit of the active slot's memory.
// +prof and +prof2 give slots of different memories, so that the limit
// alternates between 20 and 28 frames. A write that clears the idle slot's
// valid bit makes the last arm refused.
task automatic test_regs_probe_arm();
  int          rounds = 4;
  int          target;
  bit          err;
  logic [31:0] data;
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("relabel=%d", probe_relabels));
  random_state ^= 64'(seed) * 64'hD1B5_4A32_D192_ED03;
  void'(random_below(1));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  probe_valid = '{1, 1};

  // TX path not running
  apb.scw_prof_arm(1, PROBE_LEAD_MIN, err);
  if (!err) fail("arm accepted with the TX path off");

  start_loopback(arg_prof, arg_load);
  wait (tx_running);
  probe_chain_start = tx_first_word - TX_MAP_LEAD;
  probe_active = 0;

  for (int round = 0; round < rounds; round++) probe_chain_round(round);

  // Idle slot made invalid by a write once neither path holds it
  target = 1 - probe_active;
  wait_slot_free(target);
  apb.write_ok(apb.entry_addr(target, 0, 0, 0), 32'(tb_prof_entry(slot_id[target], 0, 0, 0)));
  probe_valid[target] = 0;
  scw_dpi_tx_set_slot(tx_model, target, slot_id[target], 0);
  do read_status(data); while (probe_chain_frames(cycle) + PROBE_LEAD_MAX < probe_chain_limit(
      probe_active));
  begin
    probe_arm_t arm;
    arm.setup = cycle + 2;
    arm.slot = target;
    arm.data = 32'(PROBE_LEAD_MAX << ARM_LEAD_LSB) | 32'(target);
    arm.strobe = 4'hF;
    arm.what = "invalid slot";
    probe_do_arm(arm);
  end
  load_slot(target, slot_id[target]);
  probe_valid[target] = 1;

  $display("probe: %0d arms, %0d accepted, chain end one short %0d, at %0d, one past %0d",
           probe_arms, probe_arms_accepted, probe_near_limit[0], probe_near_limit[1],
           probe_near_limit[2]);
  $display("probe: leads 7 %0d, 8 %0d, 15 %0d, 16 %0d", probe_lead_drawn[7], probe_lead_drawn[8],
           probe_lead_drawn[15], probe_lead_drawn[16]);

  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();
  check_switches(rounds);
endtask

// ============================================================================
// regs_probe_in_use
// ============================================================================
// Writes and loads of a slot in use are drawn at random addresses, B3
// entries and the memory field included, while both paths hold the slot,
// while only the receive path holds it, and while a switch is armed to the
// other slot. The counters are read through snapshots with clear at random
// times and summed against the ports and the switches made.
int unsigned probe_m_transfers = 0;
int unsigned probe_s_transfers = 0;

always @(posedge clk) begin
  if (rst_n && m_axis_tvalid === 1'b1) probe_m_transfers++;
  if (rst_n && s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) probe_s_transfers++;
end

longint probe_sums[NUM_CNT_WORDS];

// Counts restart at a snapshot with clear, so only those are summed
task automatic probe_snapshot(bit clear);
  apb.scw_status(clear);
  if (!clear) return;
  for (int word = 0; word < NUM_CNT_WORDS; word++) begin
    if (word == CNT_CORR_HI || word == CNT_DEC_HI) continue;
    if (word == CNT_CORR_LO || word == CNT_DEC_LO) probe_sums[word] += longint'(apb.counter48(word));
    else probe_sums[word] += longint'(apb.counters[word]);
  end
endtask

task automatic probe_in_use_writes(int slot, int count, string what);
  logic [31:0] data;
  bit          err;
  int          index[$];
  apb.write_ok(REG_ERR, 32'(1 << PROBE_ERR_SLOT_IN_USE));
  for (int i = 0; i < count; i++) begin
    logic [15:0] addr;
    case (random_below(5))
      0: index.push_back(PROBE_ROWS_WORD);
      1: index.push_back(PROBE_MEMORY_WORD);
      2: index.push_back(probe_index(3, int'(random_below(PROBE_ROWS_MAX)),
                                     int'(random_below(PROBE_COLS))));
      3: index.push_back(-1);
      default: index.push_back(2 + int'(random_below(PROBE_WORDS - 2)));
    endcase
    if (index[i] < 0) begin
      addr = REG_PROF_CMD;
      data = 32'((1 << PCMD_LOAD) | slot);
    end else begin
      addr = probe_addr(slot, index[i]);
      data = {random_below(32'h10000), random_below(32'h10000)};
    end
    apb.apb_write(addr, data, err,
                  index[i] < 0 || random_chance(80) ? 4'hF : 4'(1 + random_below(15)));
    if (!err) fail($sformatf("write of 0x%08h to 0x%04h accepted %s", data, addr, what));
  end
  apb.read_ok(REG_ERR, data);
  if (!data[PROBE_ERR_SLOT_IN_USE]) fail($sformatf("ERR.SLOT_IN_USE not set %s", what));
  apb.read_ok(REG_PROF_STATUS, data);
  if (!data[PST_VALID+slot] || data[PST_BUSY] || data[PST_CAUSE0+4*slot+:4] != 4'(PROBE_LEGAL))
    fail($sformatf("PROF_STATUS 0x%08h after refused writes to slot %0d %s", data, slot, what));
  foreach (index[i]) if (index[i] >= 0) probe_read_word(slot, index[i], what);
endtask

task automatic probe_image_of(int slot, int id);
  probe_take_reference(id);
  probe_image[slot] = probe_next;
endtask

task automatic test_regs_probe_in_use();
  int          target;
  int          switches = 0;
  int          expected;
  bit          err;
  logic [31:0] data;
  random_state ^= 64'(seed) * 64'hD1B5_4A32_D192_ED03;
  void'(random_below(1));

  bring_up(arg_prof, arg_ebn0, arg_iters);
  probe_image_of(0, slot_id[0]);
  probe_image_of(1, slot_id[1]);
  start_loopback(arg_prof, arg_load);
  wait_status(ST_RX_LOCK, 1, 8);
  wait_delivering(8);
  probe_snapshot(random_chance(50));

  // Slot 0 held by both paths
  read_status(data);
  if (data[ST_TX_IN_USE+:2] != 2'b01 || data[ST_RX_IN_USE+:2] != 2'b01)
    fail($sformatf("slot 0 not in use by both paths: STATUS 0x%08h", data));
  probe_in_use_writes(0, 6 + int'(random_below(6)), "while both paths hold it");

  // Idle slot 1 loaded with an illegal profile, an arm to it refused, then
  // the legal profile again
  wait_slot_free(1);
  do begin
    void'(probe_draw(100, 1));
  end while (probe_cause(probe_next, Z) == PROBE_LEGAL);
  expected = probe_cause(probe_next, Z);
  scw_dpi_tx_set_slot(tx_model, 1, slot_id[1], 0);
  scw_dpi_rx_set_slot(rx_model, 1, slot_id[1], 0);
  probe_write_image(1, 0);
  apb.write_ok(REG_PROF_CMD, 32'((1 << PCMD_LOAD) | 1));
  do apb.read_ok(REG_PROF_STATUS, data); while (data[PST_BUSY]);
  if (data[PST_VALID+1] || int'(data[PST_CAUSE1+:4]) != expected)
    fail($sformatf("illegal load of slot 1 in traffic: PROF_STATUS 0x%08h, cause %0d expected",
                   data, expected));
  do read_status(data);
  while (int'(data[ST_CHAIN_FRAMES+:8]) + PROBE_LEAD_MAX < probe_chain_limit(0));
  apb.scw_prof_arm(1, PROBE_LEAD_MAX, err);
  if (!err) fail("arm to slot 1 accepted after an illegal load");
  load_slot(1, slot_id[1]);
  probe_image_of(1, slot_id[1]);
  probe_snapshot(random_chance(50));

  // Arm to slot 1, then writes to it while the switch is armed
  arm_when_allowed(probe_draw_lead(), target);
  switches++;
  probe_in_use_writes(1, 4 + int'(random_below(4)), "while a switch is armed to it");
  wait_tx_slot(1, PROBE_LEAD_MAX + 2);

  // Slot 0 held by the receive path alone
  begin
    int polls = 0;
    do begin
      read_status(data);
      polls++;
    end while ((data[ST_TX_IN_USE] || !data[ST_RX_IN_USE]) && polls < 4000);
    if (data[ST_TX_IN_USE] || !data[ST_RX_IN_USE])
      fail($sformatf("no read with slot 0 in receive use alone: STATUS 0x%08h", data));
    else probe_in_use_writes(0, 4 + int'(random_below(4)), "while the receive path alone holds it");
  end
  probe_snapshot(random_chance(50));

  // Slot 0 reloaded once free, and a switch back to it
  wait_slot_free(0);
  load_slot(0, slot_id[0]);
  arm_when_allowed(probe_draw_lead(), target);
  switches++;
  wait_tx_slot(0, PROBE_LEAD_MAX + 2);
  probe_snapshot(random_chance(50));

  wait_frames(2 * N_PROC / 3 + 8);
  drain();
  check_tx_figures();
  check_rx_figures(8 * slots_of(arg_prof));
  check_counters();
  for (int word = 0; word < NUM_CNT_WORDS; word++) begin
    if (word == CNT_CORR_HI || word == CNT_DEC_HI) continue;
    if (word == CNT_CORR_LO || word == CNT_DEC_LO) probe_sums[word] += longint'(apb.counter48(word));
    else probe_sums[word] += longint'(apb.counters[word]);
  end
  check_scoreboard(arg_prof);
  check_all_delivered();
  check_error_free();

  // Counter sums over every snapshot against the ports
  $display("probe: RX_BLOCKS %0d against %0d transfers, TX_BLOCKS %0d against %0d",
           probe_sums[CNT_RX_BLOCKS], probe_m_transfers, probe_sums[CNT_TX_BLOCKS],
           probe_s_transfers);
  if (probe_sums[CNT_RX_BLOCKS] != longint'(probe_m_transfers))
    fail("RX_BLOCKS summed over the snapshots differs from the transfers at m_axis");
  if (probe_sums[CNT_TX_BLOCKS] != longint'(probe_s_transfers))
    fail("TX_BLOCKS summed over the snapshots differs from the transfers at s_axis");
  if (probe_sums[CNT_RX_MARKED] != 0 || probe_sums[CNT_UNCORR_POS] != 0)
    fail("marked blocks or uncorrectable positions counted in an error-free run");
  if (probe_sums[CNT_LOCK_GAIN] != 1 || probe_sums[CNT_LOCK_LOSS] != 0)
    fail($sformatf("LOCK_GAIN %0d and LOCK_LOSS %0d, one gain and no loss expected",
                   probe_sums[CNT_LOCK_GAIN], probe_sums[CNT_LOCK_LOSS]));
  if (probe_sums[CNT_RX_SWITCHES] != switches || probe_sums[CNT_UNANNOUNCED] != 0)
    fail($sformatf("RX_SWITCHES %0d and UNANNOUNCED %0d after %0d announced switches",
                   probe_sums[CNT_RX_SWITCHES], probe_sums[CNT_UNANNOUNCED], switches));
  if (probe_sums[CNT_DEC_LO] == 0) fail("no decoded bits counted");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_regs_probe_test(string name, output bit found);
  found = 1;
  case (name)
    "regs_probe_load":   test_regs_probe_load();
    "regs_probe_arm":    test_regs_probe_arm();
    "regs_probe_in_use": test_regs_probe_in_use();
    default:             found = 0;
  endcase
endtask
