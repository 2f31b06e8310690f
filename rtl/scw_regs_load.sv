// ============================================================================
// scw_regs_load.sv : profile load checker and lane table builder
// ============================================================================

module scw_regs_load
  import scw_pkg::*;
#(
    parameter int NUM_ENTRIES = NUM_MATS * MAX_ROWS * NUM_COLS
) (
    input  logic                            clk,
    input  logic                            rst,
    input  logic                            start,
    input  logic                            start_slot,
    input  logic     [1:0][            2:0] slot_rows,
    input  logic     [1:0][      MEM_W-1:0] slot_memory,
    input  entry_t   [1:0][NUM_ENTRIES-1:0] slot_entry,
    output logic                            busy,
    output logic                            done,
    output logic                            done_slot,
    output logic     [3:0]                  done_cause,
    output profile_t [1:0]                  prof
);

  import scw_regmap_pkg::*;

  localparam int LOAD_CYCLES = 30;
  localparam int COL_ENTRIES = NUM_MATS * MAX_ROWS;
  localparam int DEGREE_W = $clog2(COL_ENTRIES + 1);
  localparam int TOTAL_W = $clog2(NUM_ENTRIES + 1);

  localparam logic [4:0] LAST_COUNT = 5'(LOAD_CYCLES - 1);
  localparam logic [4:0] COLUMNS = 5'(NUM_COLS);
  localparam logic [2:0] ROWS_MIN = 3'(MIN_ROWS);
  localparam logic [2:0] ROWS_MAX = 3'(MAX_ROWS);
  localparam logic [SHIFT_W-1:0] SHIFT_LIMIT = SHIFT_W'(Z);
  localparam logic [DEGREE_W-1:0] DEGREE_MIN = DEGREE_W'(MIN_COL_EDGES);
  localparam logic [DEGREE_W-1:0] DEGREE_MAX = DEGREE_W'(MAX_COL_EDGES);
  localparam logic [TOTAL_W-1:0] EDGES_MAX = TOTAL_W'(MAX_EDGES);
  localparam logic [TOTAL_W-1:0] EDGES_SAT = TOTAL_W'(EDGE_NONE);
  localparam logic [MEM_W-1:0] MEMORY_MIN = MEM_W'(MIN_MEMORY);
  localparam logic [MEM_W-1:0] MEMORY_MAX = MEM_W'(MAX_MEMORY);

  typedef entry_t [COL_ENTRIES-1:0][NUM_COLS-1:0] slot_grid_t;

  // --------------------------------------------------------------------------
  // Sequence counter
  // --------------------------------------------------------------------------
  logic             busy_q;
  logic             slot_q;
  logic [      4:0] count_q;
  logic [      2:0] rows_q;
  logic [MEM_W-1:0] memory_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy_q   <= 1'b0;
      slot_q   <= 1'b0;
      count_q  <= '0;
      rows_q   <= '0;
      memory_q <= MEMORY_MIN;
    end else if (start) begin
      busy_q   <= 1'b1;
      slot_q   <= start_slot;
      count_q  <= '0;
      rows_q   <= slot_rows[start_slot];
      memory_q <= slot_memory[start_slot];
    end else if (busy_q) begin
      busy_q  <= count_q != LAST_COUNT;
      count_q <= count_q + 1'b1;
    end
  end

  assign busy      = busy_q;
  assign done      = busy_q && count_q == LAST_COUNT;
  assign done_slot = slot_q;

  // --------------------------------------------------------------------------
  // Column fetch
  // --------------------------------------------------------------------------
  slot_grid_t                   grid;
  logic       [            4:0] fetch_col;
  entry_t     [COL_ENTRIES-1:0] column_q;
  logic       [            4:0] column_idx_q;
  logic                         column_valid_q;

  assign grid      = slot_grid_t'(slot_entry[slot_q]);
  assign fetch_col = (count_q < COLUMNS) ? count_q : 5'd0;

  always_ff @(posedge clk) begin
    if (rst) begin
      column_q       <= '0;
      column_idx_q   <= '0;
      column_valid_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_COLS; c++) begin
        if (fetch_col == 5'(unsigned'(c))) begin
          for (int i = 0; i < COL_ENTRIES; i++) column_q[i] <= grid[i][c];
        end
      end
      column_idx_q   <= fetch_col;
      column_valid_q <= busy_q && count_q < COLUMNS;
    end
  end

  // --------------------------------------------------------------------------
  // Column checks
  // --------------------------------------------------------------------------
  // Entries are in edge order, index 4m + j.
  logic [            2:0] rows_used;
  logic [            4:0] parity_first;
  logic [            4:0] parity_col;
  logic                   in_parity;
  logic [COL_ENTRIES-1:0] active;
  logic [   DEGREE_W-1:0] degree;
  logic [   DEGREE_W-1:0] rank            [COL_ENTRIES];
  logic                   degree_bad;
  logic                   parity_bad;
  logic                   shift_bad;
  logic                   top_matrix_used;

  assign rows_used    = (rows_q > ROWS_MAX) ? ROWS_MAX : rows_q;
  assign parity_first = COLUMNS - {2'b00, rows_used};
  assign in_parity    = column_idx_q >= parity_first;
  assign parity_col   = column_idx_q - parity_first;

  always_comb begin
    degree     = '0;
    parity_bad = 1'b0;
    shift_bad  = 1'b0;
    for (int i = 0; i < COL_ENTRIES; i++) begin
      active[i] = column_q[i].nz && (3'(unsigned'(i % MAX_ROWS)) < rows_used);
      rank[i]   = degree;
      degree    = degree + DEGREE_W'(active[i]);
      if (active[i] && column_q[i].shift >= SHIFT_LIMIT) shift_bad = 1'b1;
    end
    for (int j = 0; j < MAX_ROWS; j++) begin
      logic wanted;
      wanted = (3'(unsigned'(j)) < rows_used)
               && (5'(unsigned'(j)) == parity_col || 5'(unsigned'(j)) == parity_col + 5'd1);
      if (in_parity && active[j] != wanted) parity_bad = 1'b1;
    end
    degree_bad = degree < DEGREE_MIN || degree > DEGREE_MAX;
  end

  assign top_matrix_used = |active[COL_ENTRIES-1:COL_ENTRIES-MAX_ROWS];

  // --------------------------------------------------------------------------
  // Lane selection
  // --------------------------------------------------------------------------
  logic  [      TOTAL_W-1:0] edge_base_q;
  lane_t [MAX_COL_EDGES-1:0] lane;

  always_comb begin
    for (int e = 0; e < MAX_COL_EDGES; e++) begin
      lane[e] = '0;
      for (int i = 0; i < COL_ENTRIES; i++) begin
        if (active[i] && rank[i] == DEGREE_W'(unsigned'(e))) begin
          lane[e].valid = 1'b1;
          lane[e].mat   = MAT_W'(unsigned'(i / MAX_ROWS));
          lane[e].row   = ROW_W'(unsigned'(i % MAX_ROWS));
          lane[e].shift = column_q[i].shift;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rule flags and edge count
  // --------------------------------------------------------------------------
  logic degree_fail_q;
  logic parity_fail_q;
  logic shift_fail_q;
  logic top_matrix_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      edge_base_q   <= '0;
      degree_fail_q <= 1'b0;
      parity_fail_q <= 1'b0;
      shift_fail_q  <= 1'b0;
      top_matrix_q  <= 1'b0;
    end else if (start) begin
      edge_base_q   <= '0;
      degree_fail_q <= 1'b0;
      parity_fail_q <= 1'b0;
      shift_fail_q  <= 1'b0;
      top_matrix_q  <= 1'b0;
    end else if (column_valid_q) begin
      edge_base_q   <= edge_base_q + TOTAL_W'(degree);
      degree_fail_q <= degree_fail_q | degree_bad;
      parity_fail_q <= parity_fail_q | parity_bad;
      shift_fail_q  <= shift_fail_q | shift_bad;
      top_matrix_q  <= top_matrix_q | top_matrix_used;
    end
  end

  // Memory field and B3 entries
  logic memory_bad;

  assign memory_bad = (memory_q != MEMORY_MIN && memory_q != MEMORY_MAX)
                      || (memory_q == MEMORY_MIN && top_matrix_q);

  // --------------------------------------------------------------------------
  // Cause in rule order
  // --------------------------------------------------------------------------
  always_comb begin
    if (rows_q != ROWS_MIN && rows_q != ROWS_MAX) done_cause = CAUSE_ROWS;
    else if (memory_bad) done_cause = CAUSE_MEMORY;
    else if (degree_fail_q) done_cause = CAUSE_DEGREE;
    else if (edge_base_q > EDGES_MAX) done_cause = CAUSE_EDGES;
    else if (parity_fail_q) done_cause = CAUSE_PARITY;
    else if (shift_fail_q) done_cause = CAUSE_SHIFT;
    else done_cause = CAUSE_NONE;
  end

  // --------------------------------------------------------------------------
  // Lane tables
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      prof <= '0;
    end else begin
      if (start) begin
        prof[start_slot].rows   <= slot_rows[start_slot];
        prof[start_slot].memory <= slot_memory[start_slot];
      end
      if (done) begin
        prof[slot_q].num_edges <= (edge_base_q > EDGES_SAT) ? EDGE_NONE : EDGE_W'(edge_base_q);
      end
      for (int s = 0; s < 2; s++) begin
        for (int g = 0; g < NUM_PHASES; g++) begin
          for (int a = 0; a < GROUP_COLS; a++) begin
            if (column_valid_q && slot_q == 1'(unsigned'(s))
                && column_idx_q == 5'(unsigned'(GROUP_COLS * g + a))) begin
              for (int e = 0; e < MAX_COL_EDGES; e++) begin
                prof[s].lanes[g][MAX_COL_EDGES*a+e] <= lane[e];
              end
            end
          end
        end
      end
    end
  end

endmodule
