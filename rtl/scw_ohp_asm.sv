// ============================================================================
// scw_ohp_asm.sv : client block assembly, hold and release
// ============================================================================

module scw_ohp_asm
  import scw_pkg::*;
#(
    parameter int SEQ_W = 5,
    parameter int TRUST_W = 2,
    parameter int QUEUE_DEPTH = 32
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   flush,
    // Exit word
    input  logic                   word_valid,
    input  logic                   frame_start,
    input  logic                   deliver,
    input  logic                   term,
    input  logic [    TRUST_W-1:0] frame_idx,
    input  logic [      SEQ_W-1:0] seq,
    input  logic [            2:0] info_cols,
    input  logic [  WORD_BITS-1:0] info,
    input  logic [ MAX_BLOCKS-1:0] valid_map,
    input  logic [BLOCK_IDX_W-1:0] num_blocks,
    // Position verdicts in position order
    input  logic                   verdict_valid,
    input  logic [      SEQ_W-1:0] verdict_seq,
    input  logic                   verdict_uncorrectable,
    input  logic                   verdict_trust,
    input  logic [    TRUST_W-1:0] verdict_frame_idx,
    // Client port
    output logic [   CLIENT_W-1:0] tdata,
    output logic                   tvalid,
    output logic                   tuser
);

  // Fill counts in units of the largest power of two that divides Z, so that
  // the shifter has no more steps than a whole word can need.
  localparam int UNIT = (Z % 32 == 0) ? 32 : (Z % 16 == 0) ? 16 : (Z % 8 == 0) ? 8 : 1;
  localparam int UNIT_W = $clog2(UNIT);
  localparam int BLOCK_UNITS = CLIENT_W / UNIT;
  localparam int FILL_W = $clog2(BLOCK_UNITS) + 1;
  localparam int COL_UNITS = Z / UNIT;
  localparam int MERGE_BITS = CLIENT_W + WORD_BITS;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int TRUST_FRAMES = 2 ** TRUST_W;
  localparam int SEQS = 2 ** SEQ_W;
  localparam int SPAN_MAX = 3;
  localparam int BLOCK_NUM_W = BLOCK_IDX_W + 1;
  localparam int BLOCK_SLOTS = 2 ** BLOCK_IDX_W;
  localparam logic [FILL_W-1:0] FILL_BLOCK = FILL_W'(BLOCK_UNITS);
  localparam logic [FILL_W-1:0] FILL_COLUMN = FILL_W'(COL_UNITS);
  localparam logic [FILL_W-1:0] FILL_OVERHEAD = FILL_W'(OH_BITS / UNIT);

  typedef struct packed {
    logic [SEQ_W-1:0]   seq_first;
    logic [SEQ_W-1:0]   seq_last;
    logic [TRUST_W-1:0] frame;
    logic               term;
  } record_t;

  // --------------------------------------------------------------------------
  // Fill and block count
  // --------------------------------------------------------------------------
  logic [     FILL_W-1:0] fill;
  logic [BLOCK_NUM_W-1:0] block_count;
  logic [      SEQ_W-1:0] start_seq;
  logic                   frame_ok;
  logic [ MAX_BLOCKS-1:0] map;
  logic [BLOCK_IDX_W-1:0] blocks;

  logic [     FILL_W-1:0] fill_before;
  logic [     FILL_W-1:0] fill_sum;
  logic                   emit;
  logic [      SEQ_W-1:0] first_seq;
  logic [BLOCK_NUM_W-1:0] count_before;
  logic                   ok_now;
  logic [ MAX_BLOCKS-1:0] map_now;
  logic [BLOCK_IDX_W-1:0] blocks_now;
  logic                   keep;

  always_comb begin
    logic [BLOCK_IDX_W-1:0] block;
    logic [BLOCK_SLOTS-1:0] map_wide;
    fill_before  = frame_start ? FILL_OVERHEAD : fill;
    fill_sum     = fill_before + FILL_W'(info_cols) * FILL_COLUMN;
    emit         = word_valid && fill_sum >= FILL_BLOCK;
    first_seq    = (frame_start || fill_before == '0) ? seq : start_seq;
    count_before = frame_start ? '0 : block_count;
    ok_now       = frame_start ? deliver : frame_ok && deliver;
    map_now      = frame_start ? valid_map : map;
    blocks_now   = frame_start ? num_blocks : blocks;

    // Count 0 is the overhead, so block b leaves as count b + 1.
    block        = BLOCK_IDX_W'(count_before - 1'b1);
    map_wide     = BLOCK_SLOTS'(map_now);
    keep         = emit && ok_now && count_before != '0 && block < blocks_now && map_wide[block];
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      fill        <= '0;
      block_count <= '0;
      start_seq   <= '0;
      frame_ok    <= 1'b0;
      map         <= '0;
      blocks      <= '0;
    end else if (word_valid) begin
      fill        <= emit ? fill_sum - FILL_BLOCK : fill_sum;
      block_count <= emit ? count_before + 1'b1 : count_before;
      start_seq   <= emit ? seq : first_seq;
      frame_ok    <= ok_now;
      map         <= map_now;
      blocks      <= blocks_now;
    end
  end

  // --------------------------------------------------------------------------
  // Shift into place
  // --------------------------------------------------------------------------
  logic    [MERGE_BITS-1:0] shifted;
  logic                     shift_valid;
  logic                     shift_clear;
  logic                     shift_emit;
  logic                     shift_keep;
  record_t                  shift_record;

  always_ff @(posedge clk) begin
    shifted <= MERGE_BITS'(info) << {fill_before[FILL_W-2:0], UNIT_W'(0)};
    shift_record <= '{seq_first: first_seq, seq_last: seq, frame: frame_idx, term: term};
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      shift_valid <= 1'b0;
      shift_clear <= 1'b0;
      shift_emit  <= 1'b0;
      shift_keep  <= 1'b0;
    end else begin
      shift_valid <= word_valid;
      shift_clear <= word_valid && frame_start;
      shift_emit  <= emit;
      shift_keep  <= keep;
    end
  end

  // --------------------------------------------------------------------------
  // Merge and write
  // --------------------------------------------------------------------------
  logic [CLIENT_W-1:0] partial;
  logic [MERGE_BITS-1:0] merged;
  logic push;

  assign merged = MERGE_BITS'(shift_clear ? '0 : partial) | shifted;
  assign push   = shift_valid && shift_keep;

  always_ff @(posedge clk) begin
    if (shift_valid) begin
      partial <= shift_emit ? CLIENT_W'(merged >> CLIENT_W) : merged[CLIENT_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Block queue
  // --------------------------------------------------------------------------
  logic    [QUEUE_W:0] write_ptr;
  logic    [QUEUE_W:0] read_ptr;
  record_t             records   [QUEUE_DEPTH];
  logic                pop;

  always_ff @(posedge clk) begin
    if (push) records[write_ptr[QUEUE_W-1:0]] <= shift_record;
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
    end
  end

  scw_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(CLIENT_W)
  ) u_blocks (
      .clk  (clk),
      .we   (push),
      .waddr(write_ptr[QUEUE_W-1:0]),
      .wdata(merged[CLIENT_W-1:0]),
      .re   (pop),
      .raddr(read_ptr[QUEUE_W-1:0]),
      .rdata(tdata)
  );

  // --------------------------------------------------------------------------
  // Verdicts and trust
  // --------------------------------------------------------------------------
  logic [        SEQS-1:0] uncorrectable;
  logic [TRUST_FRAMES-1:0] trusted;
  logic [       SEQ_W-1:0] done_seq;
  logic                    any_done;

  always_ff @(posedge clk) begin
    if (verdict_valid) begin
      uncorrectable[verdict_seq] <= verdict_uncorrectable;
      if (verdict_trust) trusted[verdict_frame_idx] <= !verdict_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      done_seq <= '0;
      any_done <= 1'b0;
    end else if (verdict_valid) begin
      done_seq <= verdict_seq;
      any_done <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Release
  // --------------------------------------------------------------------------
  // A block leaves once every position that it touches has its verdict. A
  // block that ends in a termination position had bits there replaced by
  // known zeros, which the verdict need not show, so it is always marked.
  record_t head;
  logic    marked;
  logic    [SEQ_W-1:0] behind;

  assign head   = records[read_ptr[QUEUE_W-1:0]];
  assign behind = done_seq - head.seq_last;
  assign pop    = write_ptr != read_ptr && any_done && !behind[SEQ_W-1];

  always_comb begin
    logic [SEQ_W-1:0] span;
    span   = head.seq_last - head.seq_first;
    marked = !trusted[head.frame] || head.term;
    for (int k = 0; k < SPAN_MAX; k++) begin
      if (SEQ_W'(unsigned'(k)) <= span) begin
        marked |= uncorrectable[head.seq_first+SEQ_W'(unsigned'(k))];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      tvalid <= 1'b0;
      tuser  <= 1'b0;
    end else begin
      tvalid <= pop;
      tuser  <= pop && marked;
    end
  end

endmodule
