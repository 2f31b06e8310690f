// ============================================================================
// scw_order_sva.sv : client block order at the deframer output
// ============================================================================

module scw_order_sva
  import scw_pkg::*;
#(
    parameter int LEAVE_BOUND    = 31,
    parameter int SLOT_END_DELAY = 26
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      clear,
    input logic     [           2:0] rows0,
    input logic     [           2:0] rows1,
    input logic                      exit_valid,
    input logic     [   PHASE_W-1:0] exit_phase,
    input pos_tag_t                  exit_tag,
    input logic     [ WORD_BITS-1:0] exit_hard,
    input logic     [MAX_BLOCKS-1:0] exit_map_zero,
    input logic                      tvalid,
    input logic     [  CLIENT_W-1:0] tdata
);

  localparam int LAST_PHASE = NUM_PHASES - 1;
  localparam int SLOTS_R3 = (POS_PER_FRAME * (NUM_COLS - 3) * Z - OH_BITS) / CLIENT_W;
  localparam int SLOTS_R4 = (POS_PER_FRAME * (NUM_COLS - 4) * Z - OH_BITS) / CLIENT_W;

  typedef struct {
    logic [CLIENT_W-1:0] data;
    longint              done;
    longint              due;
  } expected_t;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Check window
  // ==========================================================================
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  default disable iff (rst || !reset_seen);

  // ==========================================================================
  // Exit rules that the proof assumes
  // ==========================================================================
  logic               word;
  logic               word_q;
  logic               quiet_q;
  logic [PHASE_W-1:0] phase_q;
  pos_tag_t           tag_q;
  logic [        2:0] frame_rows_q;
  logic               stepped;
  int                 calm_q;

  assign word    = exit_valid && !rst;
  assign stepped = exit_phase == ((int'(phase_q) == LAST_PHASE) ? '0 : phase_q + 1'b1);

  always @(posedge clk) begin
    word_q  <= word;
    phase_q <= exit_phase;
    tag_q   <= exit_tag;
    quiet_q <= rst || clear || (quiet_q && !word);
    calm_q  <= (rst || clear || !stepped) ? 0 : calm_q + 1;
  end

  logic follows;

  assign follows = (int'(tag_q.pos) == POS_PER_FRAME - 1)
      ? exit_tag.pos == '0 && exit_tag.frame_idx == tag_q.frame_idx + 1'b1
      : exit_tag.pos == tag_q.pos + 1'b1 && exit_tag.frame_idx == tag_q.frame_idx
        && exit_tag.slot == tag_q.slot && exit_tag.deliver == tag_q.deliver;

  a_exit_valid_tag :
  assert property (exit_valid == exit_tag.valid);
  a_exit_clear_empty :
  assert property (clear |-> !exit_valid);
  a_exit_phase_steps :
  assert property (!quiet_q |-> exit_phase == ((int'(phase_q) == LAST_PHASE) ? '0 : phase_q + 1'b1));
  a_exit_calm :
  assert property (word |-> calm_q >= NUM_PHASES * 7 && stepped);
  a_exit_primed :
  assert property (word && exit_phase == '0 && exit_tag.pos == '0 && exit_tag.deliver |-> word_q);
  a_exit_run_start :
  assert property (word && (!word_q || quiet_q) |-> exit_phase == '0 && exit_tag.pos == '0);
  a_exit_slot_held :
  assert property (word_q && !clear && int'(phase_q) != LAST_PHASE |-> exit_valid && exit_tag == tag_q);
  a_exit_frame_order :
  assert property (word_q && !clear && int'(phase_q) == LAST_PHASE
                   && int'(tag_q.pos) != POS_PER_FRAME - 1 |-> exit_valid && follows);
  a_exit_rows_held :
  assert property (word && !(exit_phase == '0 && exit_tag.pos == '0)
                   |-> (exit_tag.slot ? rows1 : rows0) == frame_rows_q);
  a_exit_next_frame :
  assert property (word_q && int'(phase_q) == LAST_PHASE && exit_valid |-> follows);

  // ==========================================================================
  // Expected blocks
  // ==========================================================================
  // Payload bits are gathered into blocks in frame bit order. A block joins
  // the queue once its last bit has left the window, if the valid map selects
  // it in a delivered frame.
  expected_t              expected       [$];
  logic [   CLIENT_W-1:0] gather_q;
  logic [ MAX_BLOCKS-1:0] frame_map_q;
  int                     base_q;
  longint                 cycle;
  logic                   expected_valid;
  logic [   CLIENT_W-1:0] expected_data;
  longint                 expected_done;
  longint                 expected_due;
  longint                 expected_wait;
  longint                 last_slot_end_q;
  int                     slot_rank_q;
  int                     checked_count;
  int                     dropped_count;

  initial begin
    cycle         = 0;
    last_slot_end_q = -1;
    slot_rank_q     = 0;
    checked_count = 0;
    dropped_count = 0;
  end

  final begin
    $display("order: %0d blocks checked, %0d dropped by a reset or a clear", checked_count,
             dropped_count);
  end

  always @(posedge clk) begin
    logic [2:0] frame_rows;
    logic [BLOCK_IDX_W-1:0] frame_slots;
    logic [MAX_BLOCKS-1:0] frame_map;
    logic frame_start;
    int base;
    int cols;
    logic [CLIENT_W-1:0] gather;
    longint last_slot_end;
    int slot_rank;

    cycle <= cycle + 1;

    if (tvalid && !rst && expected.size() != 0) begin
      void'(expected.pop_front());
      checked_count <= checked_count + 1;
    end
    if ((rst || clear) && reset_seen) dropped_count <= dropped_count + expected.size();
    if (rst || clear) expected.delete();

    frame_start = word && exit_phase == '0 && exit_tag.pos == '0;
    frame_rows  = frame_start ? (exit_tag.slot ? rows1 : rows0) : frame_rows_q;
    frame_slots = (frame_rows == 3'(MIN_ROWS)) ? BLOCK_IDX_W'(SLOTS_R3) : BLOCK_IDX_W'(SLOTS_R4);
    frame_map   = frame_start ? exit_hard[OH_MAP_LSB+:MAX_BLOCKS] | exit_map_zero
                              : frame_map_q;
    base        = frame_start ? 0 : base_q;
    cols        = NUM_COLS - int'(frame_rows) - GROUP_COLS * int'(exit_phase);
    cols        = (cols < 0) ? 0 : (cols > GROUP_COLS) ? GROUP_COLS : cols;

    gather        = gather_q;
    last_slot_end = last_slot_end_q;
    slot_rank     = slot_rank_q;

    if (word) begin
      for (int i = 0; i < cols * Z; i++) begin
        int n;
        int block;
        int bit_idx;
        n = base + i;
        if (n >= OH_BITS) begin
          block           = (n - OH_BITS) / CLIENT_W;
          bit_idx         = (n - OH_BITS) % CLIENT_W;
          gather[bit_idx] = exit_hard[i];
          if (bit_idx == CLIENT_W - 1 && exit_tag.deliver && block < int'(frame_slots)
              && frame_map[block]) begin
            longint slot_end;
            slot_end      = cycle + longint'(LAST_PHASE) - longint'(exit_phase);
            slot_rank     = (slot_end == last_slot_end) ? slot_rank + 1 : 0;
            last_slot_end = slot_end;
            expected.push_back('{
                data: gather,
                done: cycle,
                due: slot_end + longint'(SLOT_END_DELAY) + longint'(slot_rank)
            });
          end
        end
      end
      frame_rows_q <= frame_rows;
      frame_map_q  <= frame_map;
      base_q       <= base + cols * Z;
    end
    gather_q        <= gather;
    last_slot_end_q <= last_slot_end;
    slot_rank_q     <= slot_rank;

    expected_valid <= expected.size() != 0;
    expected_data  <= (expected.size() != 0) ? expected[0].data : '0;
    expected_done  <= (expected.size() != 0) ? expected[0].done : cycle;
    expected_due   <= (expected.size() != 0) ? expected[0].due : cycle;
  end

  assign expected_wait = cycle - expected_done;

  // ==========================================================================
  // Order, once and in time
  // ==========================================================================
  // A block may still leave in the cycle of a clear, never after it.
  a_block_once :
  assert property (tvalid |-> expected_valid);
  a_block_in_order :
  assert property (tvalid |-> tdata == expected_data);
  a_block_in_time :
  assert property (expected_valid |-> expected_wait <= longint'(LEAVE_BOUND));
  // The first block that ends in an exit slot leaves SLOT_END_DELAY cycles
  // after the slot's last cycle, and each further one a cycle later.
  a_block_slot_time :
  assert property (tvalid |-> cycle == expected_due);

  c_block_left :
  cover property (tvalid);
  c_block_dropped :
  cover property (clear && expected_valid);

endmodule

bind scw_ohp scw_order_sva u_order_sva (
    .clk          (clk),
    .rst          (rst),
    .clear        (arm.clear),
    .rows0        (cfg.prof[0].rows),
    .rows1        (cfg.prof[1].rows),
    .exit_valid   (exitp.valid),
    .exit_phase   (exitp.phase),
    .exit_tag     (exitp.tag),
    .exit_hard    (exitp.hard),
    .exit_map_zero(exitp.zero[OH_MAP_LSB+:MAX_BLOCKS]),
    .tvalid       (m_axis.tvalid),
    .tdata        (m_axis.tdata)
);
