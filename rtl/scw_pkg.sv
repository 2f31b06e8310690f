// ============================================================================
// scw_pkg.sv : build options, widths, fields and shared types
// ============================================================================

`ifndef SCW_Z
`define SCW_Z 160
`endif
`ifndef SCW_N_PROC
`define SCW_N_PROC 12
`endif

package scw_pkg;

  // --------------------------------------------------------------------------
  // Build options
  // --------------------------------------------------------------------------
  localparam int Z                = `SCW_Z;
  localparam int N_PROC           = `SCW_N_PROC;

  // --------------------------------------------------------------------------
  // Code and frame geometry
  // --------------------------------------------------------------------------
  localparam int NUM_COLS         = 24;
  localparam int GROUP_COLS       = 4;
  localparam int NUM_PHASES       = 6;
  localparam int POS_PER_FRAME    = 12;
  localparam int WORDS_PER_FRAME  = POS_PER_FRAME * NUM_PHASES;
  localparam int NUM_MATS         = 4;
  localparam int MAX_ROWS         = 4;
  localparam int MIN_ROWS         = 3;
  localparam int MAX_COL_EDGES    = 4;
  localparam int MIN_COL_EDGES    = 3;
  localparam int MAX_EDGES        = 80;
  localparam int LANES            = GROUP_COLS * MAX_COL_EDGES;
  localparam int WORD_BITS        = GROUP_COLS * Z;
  localparam int POS_BITS         = NUM_COLS * Z;
  localparam int FRAME_BITS       = WORDS_PER_FRAME * WORD_BITS;
  localparam int SHIFT_W          = 8;
  localparam int ROT_W            = $clog2(Z);
  localparam int EDGE_W           = 7;
  localparam int ROW_W            = 2;
  localparam int MAT_W            = 2;
  localparam int MEM_W            = 2;
  localparam int MIN_MEMORY       = 2;
  localparam int MAX_MEMORY       = 3;
  localparam int COL_W            = 5;
  localparam int PHASE_W          = 3;
  localparam int POS_W            = 4;
  localparam int WORD_IDX_W       = 7;
  localparam int FRAME_IDX_W      = 4;
  localparam int PLACE_W          = 7;
  localparam logic [EDGE_W-1:0] EDGE_NONE = '1;
  localparam logic [PLACE_W-1:0] PLACE_NONE = '1;

  // --------------------------------------------------------------------------
  // Number formats
  // --------------------------------------------------------------------------
  localparam int LLR_W            = 6;
  localparam int POST_W           = 8;
  localparam int MAG_W            = 4;
  localparam int MSG_W            = MAG_W + 1;
  localparam int DELTA_W          = 8;
  localparam int ITER_W           = 4;
  localparam int OFFSET_W         = 2;
  localparam int LLR_MAX          = 31;
  localparam int POST_MAX         = 127;
  localparam int MAG_MAX          = 15;
  localparam int KNOWN_ZERO_POST  = POST_MAX;

  // --------------------------------------------------------------------------
  // Window schedule
  // --------------------------------------------------------------------------
  // Stage 3*N_PROC+3 holds only the last processor's B3 write-back.
  localparam int N_STAGES         = 3 * N_PROC + 4;
  localparam int WB_LAG           = 4;
  localparam int ENTRY_DELAY      = 3 * NUM_PHASES;
  localparam int ARM_DELAY_SLOTS  = 4;

  // --------------------------------------------------------------------------
  // Client, overhead and frame rules
  // --------------------------------------------------------------------------
  localparam int CLIENT_W         = 1024;
  localparam int OH_BITS          = 512;
  localparam int AW_BITS          = 64;
  localparam int MAX_BLOCKS       = 38;
  localparam int BLOCK_IDX_W      = 6;
  localparam int OH_SLOT_BIT      = 64;
  localparam int OH_ANN_VALID_BIT = 65;
  localparam int OH_ANN_SLOT_BIT  = 66;
  localparam int OH_COUNT_LSB     = 67;
  localparam int OH_COUNT_W       = 4;
  localparam int OH_LAST_BIT      = 71;
  localparam int OH_MAP_LSB       = 72;
  localparam int CRC_W            = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h04C1_1DB7;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [30:0] PRBS_SEED = 31'h7FFF_FFFF;
  localparam int MIN_LEAD         = 8;
  localparam int MAX_LEAD         = 15;
  localparam int MIN_CHAIN_FRAMES_M2 = 20;
  localparam int MIN_CHAIN_FRAMES_M3 = 28;
  localparam int TX_MAP_LEAD      = 48;
  localparam int TX_FIFO_DEPTH    = 80;

  // --------------------------------------------------------------------------
  // Aligner rules
  // --------------------------------------------------------------------------
  localparam int AW_HIT_MAX_DIST  = 8;
  localparam int LOCK_HITS        = 3;
  localparam int LOSS_MISSES      = 4;

  // Alignment word, bit i is line bit i of frame word 0
  localparam logic [AW_BITS-1:0] ALIGN_WORD = 64'hC273_092F_25BD_6AAA;

  // --------------------------------------------------------------------------
  // Profile and lane tables
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic               nz;
    logic [SHIFT_W-1:0] shift;
  } entry_t;

  typedef entry_t [NUM_MATS-1:0][MAX_ROWS-1:0][NUM_COLS-1:0] entry_table_t;

  // Lane l = 4*(column in group) + e handles the e-th edge of that column.
  typedef struct packed {
    logic               valid;
    logic [MAT_W-1:0]   mat;
    logic [ROW_W-1:0]   row;
    logic [SHIFT_W-1:0] shift;
  } lane_t;

  typedef lane_t [LANES-1:0]                group_lanes_t;
  typedef group_lanes_t [NUM_PHASES-1:0]    lane_table_t;

  // Lane as the check processors use it
  typedef struct packed {
    logic               valid;
    logic [MAT_W-1:0]   mat;
    logic [ROW_W-1:0]   row;
    logic [ROT_W-1:0]   shift;
  } proc_lane_t;

  typedef proc_lane_t [LANES-1:0]           proc_lanes_t;

  typedef struct packed {
    logic [MEM_W-1:0]   memory;
    logic [2:0]         rows;
    logic [EDGE_W-1:0]  num_edges;
    lane_table_t        lanes;
  } profile_t;

  // --------------------------------------------------------------------------
  // Decoder data
  // --------------------------------------------------------------------------
  typedef logic signed [LLR_W-1:0]   llr_t;
  typedef logic signed [POST_W-1:0]  post_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // A posterior beyond 2 MAG_MAX + 1 either way gives the same limited |Q| and
  // sign of Q, so the check processors shift it clamped to that range.
  localparam int LANE_POST_W      = MAG_W + 2;
  localparam int LANE_POST_MAX    = 2 * MAG_MAX + 1;
  typedef logic signed [LANE_POST_W-1:0] lane_post_t;

  typedef llr_t   [WORD_BITS-1:0]    llr_word_t;
  typedef post_t  [WORD_BITS-1:0]    post_word_t;
  typedef delta_t [WORD_BITS-1:0]    delta_word_t;

  // Row part of a check state, idx is the place 16k + l of the minimum
  typedef struct packed {
    logic [MAG_W-1:0]   min1;
    logic [MAG_W-1:0]   min2;
    logic [PLACE_W-1:0] idx;
  } row_state_t;

  typedef struct packed {
    row_state_t [MAX_ROWS-1:0] rows;
    logic [MAX_ROWS-1:0]       parity;
  } check_rows_t;

  typedef check_rows_t [Z-1:0]       rb_rows_t;

  // Row part of the zero check state, whose messages are all zero
  localparam check_rows_t ZERO_CHECK_ROWS = '{
      rows: '{default: row_state_t'{min1: '0, min2: '0, idx: PLACE_NONE}},
      parity: '0
  };

  // Signs of one phase, lane l of check z
  typedef logic [Z-1:0][LANES-1:0]   phase_signs_t;

  // Row-block descriptor, made as the row block's own position enters
  typedef struct packed {
    logic                valid;
    logic                slot;
    logic                skip;
    logic                mask_b1;
    logic                mask_b2;
    logic                mask_b3;
    logic [ITER_W-1:0]   iters;
    logic [OFFSET_W-1:0] offset;
    logic                early_stop;
    logic                prev_sat;
    logic                stop;
  } rb_desc_t;

  // Position tag, made at entry
  typedef struct packed {
    logic                   valid;
    logic                   slot;
    logic                   deliver;
    logic                   term;
    logic                   last_frame;
    logic                   chain_start;
    logic [MEM_W-1:0]       memory;
    logic [FRAME_IDX_W-1:0] frame_idx;
    logic [POS_W-1:0]       pos;
  } pos_tag_t;

  // Histogram bin per row block: first satisfied processor, N_PROC for none
  localparam int HIST_BINS        = N_PROC + 1;
  localparam int HIST_W           = $clog2(HIST_BINS + 1);
  localparam int UPD_W            = $clog2(N_PROC + 1);

  // --------------------------------------------------------------------------
  // Statistics events
  // --------------------------------------------------------------------------
  localparam int BITCNT_W         = $clog2(POS_BITS + 1);
  localparam int CNT_W            = 32;
  localparam int WIDE_CNT_W       = 48;

  // --------------------------------------------------------------------------
  // Error bits
  // --------------------------------------------------------------------------
  localparam int ERR_SLOT_IN_USE  = 0;
  localparam int ERR_PROF_ILLEGAL = 1;
  localparam int ERR_ARM_REFUSED  = 2;
  localparam int ERR_ITER_RANGE   = 3;
  localparam int ERR_RX_SLOT_INV  = 4;
  localparam int ERR_UNANNOUNCED  = 5;
  localparam int ERR_TX_SLOT_INV  = 6;
  localparam int ERR_ADDR         = 7;
  localparam int ERR_UNCORR       = 8;
  localparam int ERR_LOCK_LOSS    = 9;
  localparam int NUM_ERR          = 10;

endpackage
