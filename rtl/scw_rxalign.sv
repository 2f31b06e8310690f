// ============================================================================
// scw_rxalign.sv : receive aligner on LLR signs
// ============================================================================

module scw_rxalign
  import scw_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst,
          scw_cfg_if.unit                          cfg,
    input logic              [WORD_BITS*LLR_W-1:0] rx_llr,
    input logic                                    rx_valid,
          scw_rxword_if.src                        out,
          scw_rxctl_if.align                       rxctl,
          scw_event_if.align                       ev
);

  localparam int ALIGN_OFFSET_W = $clog2(WORD_BITS);
  localparam int COARSE = 32;
  localparam int COARSE_W = $clog2(COARSE);
  localparam int ROTATED_BITS = WORD_BITS + COARSE - 1;
  localparam int HITS_W = $clog2(LOCK_HITS);
  localparam int MISSES_W = $clog2(LOSS_MISSES);
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_FRAME - 1);
  localparam logic [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam logic [LLR_W-1:0] LLR_MIN_SAT = {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1};
  localparam logic [HITS_W-1:0] HITS_LAST = HITS_W'(LOCK_HITS - 1);
  localparam logic [MISSES_W-1:0] MISSES_LAST = MISSES_W'(LOSS_MISSES - 1);

  typedef enum logic [1:0] {
    HUNT,
    CONFIRM,
    LOCKED
  } align_state_e;

  typedef logic [WORD_BITS-1:0] plane_t;

  logic clear;

  assign clear = rst || !cfg.rx_en;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  // LLRs are held as six bit planes so that the rotator shifts plain vectors.
  plane_t       current        [LLR_W];
  plane_t       previous       [LLR_W];
  logic   [3:0] stage_valid;
  logic         previous_valid;

  always_ff @(posedge clk) begin
    for (int i = 0; i < WORD_BITS; i++) begin
      logic [LLR_W-1:0] llr;
      llr = rx_valid ? rx_llr[i*LLR_W+:LLR_W] : '0;
      if (llr == LLR_MIN) llr = LLR_MIN_SAT;
      for (int b = 0; b < LLR_W; b++) current[b][i] <= llr[b];
    end
    previous <= current;
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      stage_valid    <= '0;
      previous_valid <= 1'b0;
    end else begin
      stage_valid    <= {stage_valid[2:0], 1'b1};
      previous_valid <= stage_valid[0];
    end
  end

  // --------------------------------------------------------------------------
  // Search
  // --------------------------------------------------------------------------
  logic [   2*WORD_BITS-1:0] sign_window;
  logic [ALIGN_OFFSET_W-1:0] offset;
  logic                      hunt_hit;
  logic [ALIGN_OFFSET_W-1:0] hunt_offset;
  logic                      check_hit;
  logic                      check_polarity;

  // The word before the first one after reset reads as a gap.
  assign sign_window = {current[LLR_W-1], previous[LLR_W-1] & {WORD_BITS{previous_valid}}};

  scw_rxalign_search #(
      .OFFSETS(WORD_BITS),
      .ALIGN_OFFSET_W(ALIGN_OFFSET_W)
  ) u_search (
      .clk           (clk),
      .window        (sign_window),
      .check_offset  (offset),
      .hunt_hit      (hunt_hit),
      .hunt_offset   (hunt_offset),
      .check_hit     (check_hit),
      .check_polarity(check_polarity)
  );

  // --------------------------------------------------------------------------
  // Rotator
  // --------------------------------------------------------------------------
  logic   [ROTATED_BITS-1:0] coarse[LLR_W];
  plane_t                    fine  [LLR_W];
  plane_t                    delay1[LLR_W];
  plane_t                    delay2[LLR_W];

  always_ff @(posedge clk) begin
    for (int b = 0; b < LLR_W; b++) begin
      coarse[b] <= ROTATED_BITS'({current[b], previous[b]} >> {offset[ALIGN_OFFSET_W-1:COARSE_W], COARSE_W'(0)});
      fine[b] <= WORD_BITS'(coarse[b] >> offset[COARSE_W-1:0]);
    end
    delay1 <= fine;
    delay2 <= delay1;
  end

  // --------------------------------------------------------------------------
  // Hunt, confirm and lock
  // --------------------------------------------------------------------------
  align_state_e                      state;
  align_state_e                      state_next;
  logic         [        HITS_W-1:0] hits;
  logic         [        HITS_W-1:0] hits_next;
  logic         [      MISSES_W-1:0] misses;
  logic         [      MISSES_W-1:0] misses_next;
  logic         [ALIGN_OFFSET_W-1:0] offset_next;
  logic         [    WORD_IDX_W-1:0] word_idx;
  logic         [    WORD_IDX_W-1:0] word_idx_next;
  logic                              frame_hit;
  logic                              frame_hit_next;
  logic                              frame_polarity;
  logic                              frame_polarity_next;
  logic                              deliver;
  logic                              gain;
  logic                              loss;
  logic                              miss;

  always_comb begin
    logic search;
    state_next          = state;
    hits_next           = hits;
    misses_next         = misses;
    offset_next         = offset;
    word_idx_next       = (word_idx == LAST_WORD) ? '0 : word_idx + 1'b1;
    frame_hit_next      = frame_hit;
    frame_polarity_next = frame_polarity;
    deliver             = 1'b0;
    gain                = 1'b0;
    loss                = 1'b0;
    miss                = 1'b0;
    search              = 1'b0;

    if (stage_valid[3]) begin
      case (state)
        HUNT: search = 1'b1;

        CONFIRM: begin
          if (word_idx == '0) begin
            if (!check_hit) begin
              search = 1'b1;
            end else if (hits == HITS_LAST) begin
              state_next          = LOCKED;
              misses_next         = '0;
              frame_hit_next      = 1'b1;
              frame_polarity_next = check_polarity;
              deliver             = 1'b1;
              gain                = 1'b1;
            end else begin
              hits_next = hits + 1'b1;
            end
          end
        end

        LOCKED: begin
          if (word_idx == '0) begin
            frame_hit_next = check_hit;
            if (check_hit) begin
              frame_polarity_next = check_polarity;
              misses_next         = '0;
            end else begin
              miss = 1'b1;
              if (misses == MISSES_LAST) begin
                loss   = 1'b1;
                search = 1'b1;
              end else begin
                misses_next = misses + 1'b1;
              end
            end
          end
          deliver = !loss;
        end

        default: state_next = HUNT;
      endcase

      // A word that ends a confirmation or a lock is searched at once.
      if (search) begin
        if (hunt_hit) begin
          state_next    = CONFIRM;
          hits_next     = HITS_W'(1'b1);
          offset_next   = hunt_offset;
          word_idx_next = WORD_IDX_W'(1'b1);
        end else begin
          state_next = HUNT;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      state          <= HUNT;
      hits           <= '0;
      misses         <= '0;
      offset         <= '0;
      word_idx       <= '0;
      frame_hit      <= 1'b0;
      frame_polarity <= 1'b0;
    end else begin
      state          <= state_next;
      hits           <= hits_next;
      misses         <= misses_next;
      offset         <= offset_next;
      word_idx       <= word_idx_next;
      frame_hit      <= frame_hit_next;
      frame_polarity <= frame_polarity_next;
    end
  end

  // --------------------------------------------------------------------------
  // Descrambler
  // --------------------------------------------------------------------------
  plane_t pattern;

  scw_rxalign_prbs u_prbs (
      .clk    (clk),
      .rst    (clear),
      .restart(word_idx == LAST_WORD),
      .pattern(pattern)
  );

  // --------------------------------------------------------------------------
  // Output word
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int i = 0; i < WORD_BITS; i++) begin
      logic signed [LLR_W-1:0] llr;
      for (int b = 0; b < LLR_W; b++) llr[b] = delay2[b][i];
      out.llr[i] <= pattern[i] ? -llr : llr;
    end
    out.word_idx    <= word_idx;
    out.aw_hit      <= frame_hit_next;
    out.aw_polarity <= frame_polarity_next;
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      out.valid      <= 1'b0;
      out.lock_start <= 1'b0;
      rxctl.lock     <= 1'b0;
      ev.lock_gain   <= 1'b0;
      ev.lock_loss   <= 1'b0;
      ev.aw_miss     <= 1'b0;
      ev.gap_word    <= 1'b0;
    end else begin
      out.valid      <= deliver;
      out.lock_start <= gain;
      rxctl.lock     <= state_next == LOCKED;
      ev.lock_gain   <= gain;
      ev.lock_loss   <= loss;
      ev.aw_miss     <= miss;
      ev.gap_word    <= !rx_valid;
    end
  end

  // The error bit takes the counter event, because a reset also drops the
  // lock and must not set it.
  assign rxctl.lock_loss = ev.lock_loss;

endmodule
