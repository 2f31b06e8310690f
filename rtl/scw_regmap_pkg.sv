// ============================================================================
// scw_regmap_pkg.sv : APB register addresses and fields
// ============================================================================

package scw_regmap_pkg;

  localparam int ADDR_W             = 16;
  localparam int DATA_W             = 32;

  // --------------------------------------------------------------------------
  // Control and status
  // --------------------------------------------------------------------------
  localparam logic [ADDR_W-1:0] REG_ID          = 16'h0000;
  localparam logic [ADDR_W-1:0] REG_BUILD       = 16'h0004;
  localparam logic [ADDR_W-1:0] REG_CTRL        = 16'h0008;
  localparam logic [ADDR_W-1:0] REG_DEC         = 16'h000C;
  localparam logic [ADDR_W-1:0] REG_STATUS      = 16'h0010;
  localparam logic [ADDR_W-1:0] REG_ERR         = 16'h0014;
  localparam logic [ADDR_W-1:0] REG_IRQ_EN      = 16'h0018;
  localparam logic [ADDR_W-1:0] REG_PROF_CMD    = 16'h0020;
  localparam logic [ADDR_W-1:0] REG_PROF_STATUS = 16'h0024;
  localparam logic [ADDR_W-1:0] REG_ARM         = 16'h0030;
  localparam logic [ADDR_W-1:0] REG_SNAP        = 16'h0040;
  localparam logic [ADDR_W-1:0] REG_CNT_BASE    = 16'h0044;
  localparam logic [ADDR_W-1:0] REG_HIST_BASE   = 16'h0100;
  localparam logic [ADDR_W-1:0] REG_SLOT_BASE   = 16'h1000;
  localparam logic [ADDR_W-1:0] REG_SLOT_STRIDE = 16'h1000;
  localparam logic [ADDR_W-1:0] SLOT_ROWS       = 16'h0000;
  localparam logic [ADDR_W-1:0] SLOT_MEMORY     = 16'h0004;
  localparam logic [ADDR_W-1:0] SLOT_ENTRY_BASE = 16'h0400;

  localparam logic [DATA_W-1:0] ID_VALUE        = 32'h5343_4C44;

  // CTRL fields
  localparam int CTRL_TX_EN      = 0;
  localparam int CTRL_RX_EN      = 1;
  localparam int CTRL_TX_SLOT    = 2;
  localparam int CTRL_TX_SRST    = 4;
  localparam int CTRL_RX_SRST    = 5;
  localparam int CTRL_GATE_OPEN  = 8;

  // DEC fields
  localparam int DEC_ITERS_LSB   = 0;
  localparam int DEC_OFFSET_LSB  = 8;
  localparam int DEC_OFFSET_RESET = 1;
  localparam int DEC_EARLY_STOP  = 12;

  // STATUS fields
  localparam int ST_TX_RUN       = 0;
  localparam int ST_TX_SLOT      = 1;
  localparam int ST_TX_PENDING   = 2;
  localparam int ST_RX_LOCK      = 3;
  localparam int ST_RX_SLOT      = 4;
  localparam int ST_RX_RUN       = 5;
  localparam int ST_RX_ARMED     = 6;
  localparam int ST_SLOT_VALID   = 8;
  localparam int ST_TX_IN_USE    = 10;
  localparam int ST_RX_IN_USE    = 12;
  localparam int ST_COUNTDOWN    = 16;
  localparam int ST_CHAIN_FRAMES = 24;

  // PROF_CMD and PROF_STATUS fields
  localparam int PCMD_SLOT       = 0;
  localparam int PCMD_LOAD       = 8;
  localparam int PST_VALID       = 0;
  localparam int PST_BUSY        = 2;
  localparam int PST_CAUSE0      = 8;
  localparam int PST_CAUSE1      = 12;

  typedef enum logic [3:0] {
    CAUSE_NONE    = 4'd0,
    CAUSE_ROWS    = 4'd1,
    CAUSE_DEGREE  = 4'd2,
    CAUSE_EDGES   = 4'd3,
    CAUSE_PARITY  = 4'd4,
    CAUSE_SHIFT   = 4'd5,
    CAUSE_MEMORY  = 4'd6
  } load_cause_e;

  // ARM fields
  localparam int ARM_SLOT        = 0;
  localparam int ARM_LEAD_LSB    = 8;

  // SNAP fields
  localparam int SNAP_TAKE       = 0;
  localparam int SNAP_CLEAR      = 1;

  // Slot entry fields
  localparam int ENTRY_NZ        = 16;

  // --------------------------------------------------------------------------
  // Counter words, in address order from REG_CNT_BASE
  // --------------------------------------------------------------------------
  typedef enum int {
    CNT_CORR_LO       = 0,
    CNT_CORR_HI       = 1,
    CNT_DEC_LO        = 2,
    CNT_DEC_HI        = 3,
    CNT_UNCORR_POS    = 4,
    CNT_LOCK_GAIN     = 5,
    CNT_LOCK_LOSS     = 6,
    CNT_AW_MISS       = 7,
    CNT_GAP_WORDS     = 8,
    CNT_RX_SWITCHES   = 9,
    CNT_UNANNOUNCED   = 10,
    CNT_RX_BLOCKS     = 11,
    CNT_RX_MARKED     = 12,
    CNT_TX_BLOCKS     = 13,
    CNT_UPDATES       = 14
  } cnt_word_e;
  localparam int NUM_CNT_WORDS   = 15;

endpackage
