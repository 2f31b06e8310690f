// ============================================================================
// tb_line.sv : line paths into rx_llr
// ============================================================================

module tb_line
  import scw_pkg::*;
  import tb_pkg::*;
(
    input  logic                            clk,
    input  longint unsigned                 cycle,
    input  logic            [WORD_BITS-1:0] tx_data,
    input  logic                            tx_valid,
    output logic            [ LLR_BITS-1:0] rx_llr,
    output logic                            rx_valid
);

  localparam int MODE_IDLE = 0;
  localparam int MODE_LOOP = 1;
  localparam int MODE_INJECT = 2;

  typedef struct {
    llr_bits_t llr;
    bit        valid;
    longint    tag;
    longint    end_tag;
    bit        frame_start;
    bit        source;
  } line_entry_t;

  // --------------------------------------------------------------------------
  // Settings, written by the test
  // --------------------------------------------------------------------------
  int                              mode = MODE_IDLE;
  int unsigned                     delay = 4;
  int unsigned                     bit_offset = 0;
  int                              chan = -1;
  bit                              noiseless = 0;
  int                              clean_level = 31;

  // Channel burst that starts with the word of source tag burst_tag
  longint                          burst_tag = -1;
  int                              burst_kind = 0;
  int                              burst_words = 0;
  real                             burst_ebn0 = 0.0;
  bit                              burst_done = 0;
  int unsigned                     bursts = 0;

  // Erasures after the channel: LLRs 0 to llrs - 1 of the words from source
  // tag first on are set to zero, or negated with negate, over words words,
  // or with negate and a nonzero magnitude given that magnitude and the wrong
  // sign,
  // skipping word 5 of each position counted from first when keep_word5 is
  // set. They erase an alignment word alone, or the information columns of
  // whole positions at rate 5/6 and all but column 20 at rate 7/8.
  typedef struct {
    longint first;
    int     words;
    int     llrs;
    bit     keep_word5;
    bit     negate;
    int     magnitude;
  } erasure_t;

  erasure_t                        erasures                            [$];
  int unsigned                     erases = 0;

  function automatic void add_erasure(longint first, int words, int llrs, bit keep_word5,
                                      bit negate = 0, int magnitude = 0);
    erasure_t entry;
    entry.first = first;
    entry.words = words;
    entry.llrs = llrs;
    entry.keep_word5 = keep_word5;
    entry.negate = negate;
    entry.magnitude = magnitude;
    erasures.push_back(entry);
  endfunction

  // Generator of model-made line streams
  int                              gen = -1;
  int unsigned                     gen_num = 0;
  int unsigned                     gen_den = 1;
  longint unsigned                 gen_credit = 0;
  longint                          gen_cycle = 0;
  bit                              gen_clients = 1;
  int unsigned                     gen_seq = 0;
  longint                          gen_block_cycle                     [$];
  longint unsigned                 gen_state = 64'hD1B5_4A32_D192_ED03;
  block_scoreboard                 sb;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  // The tag of an rx_llr word is the cycle of its tx_data word in loopback
  // and the generator cycle in injection, or -1 for a word with no source.
  // At a nonzero bit offset a word starts with the last bits of the source
  // word before its own, so rx_end_tag names the source word whose last LLR
  // it carries, or -1.
  // rx_frame_start marks the word that holds bit 0 of a source frame, and
  // rx_source is low for a word sent while the source had no word.
  line_entry_t                     pipe                                [$];
  longint                          rx_tag;
  longint                          rx_end_tag;
  bit                              rx_frame_start;
  bit                              rx_source;
  longint unsigned                 loop_words = 0;
  longint unsigned                 words_out = 0;
  bit              [WORD_BITS-1:0] previous = '0;
  longint                          previous_tag = -1;

  initial begin
    rx_llr         = '0;
    rx_valid       = 1'b0;
    rx_end_tag     = -1;
    rx_frame_start = 1'b0;
    rx_source      = 1'b0;
    void'($value$plusargs("line_offset=%d", bit_offset));
  end

  function automatic void set_generator_load(int unsigned ppm, int unsigned slots);
    gen_num = ppm * slots;
    gen_den = 72_000_000;
  endfunction

  // Bits of the source word delayed by bit_offset line bits
  function automatic bit [WORD_BITS-1:0] shifted(bit [WORD_BITS-1:0] current);
    bit [2*WORD_BITS-1:0] both;
    both = {current, previous};
    return both[WORD_BITS-bit_offset+:WORD_BITS];
  endfunction

  // Noiseless 6-bit LLRs of +clean_level for bit 0 and -clean_level for bit 1
  function automatic llr_bits_t clean_llr(bit [WORD_BITS-1:0] bits);
    llr_bits_t llr;
    for (int i = 0; i < WORD_BITS; i++)
      llr[LLR_W*i+:LLR_W] = bits[i] ? LLR_W'(-clean_level) : LLR_W'(clean_level);
    return llr;
  endfunction

  always @(posedge clk) begin
    line_entry_t                 entry;
    bit          [WORD_BITS-1:0] word;
    bit                          word_valid;
    bit                          frame_start;
    longint                      tag;

    // Source word of this cycle. The framer sends frame after frame from
    // the first word with tx_valid high, and the generator starts its
    // frames at multiples of the frame length.
    word_valid = 0;
    word = '0;
    tag = -1;
    frame_start = 0;
    if (mode == MODE_LOOP) begin
      word_valid = tx_valid;
      word = tx_data;
      tag = longint'(cycle);
      frame_start = tx_valid && loop_words % WORDS_PER_FRAME == 0;
    end else if (mode == MODE_INJECT && gen >= 0) begin
      bit [CLIENT_W-1:0] data;
      if (gen_clients && gen_num != 0) begin
        gen_credit += gen_num;
        while (gen_credit >= gen_den) begin
          gen_credit -= gen_den;
          data = make_block(gen_seq, gen_state);
          gen_seq++;
          scw_dpi_tx_block(gen, gen_cycle, data);
          gen_block_cycle.push_back(gen_cycle);
          if (sb != null) sb.add_sent(data, cycle);
        end
      end
      word_valid = scw_dpi_tx_word(gen, gen_cycle, word) != 0;
      tag = gen_cycle;
      frame_start = word_valid && gen_cycle % WORDS_PER_FRAME == 0;
      gen_cycle++;
    end
    loop_words = mode == MODE_LOOP && tx_valid ? loop_words + 1 : 0;

    // Offset, channel and delay
    entry.tag         = tag;
    entry.end_tag     = !word_valid ? -1 : bit_offset == 0 ? tag : previous_tag;
    entry.frame_start = frame_start;
    entry.source      = word_valid;
    entry.valid       = 0;
    entry.llr         = '0;
    if (word_valid) begin
      bit [WORD_BITS-1:0] line_word;
      line_word = bit_offset == 0 ? word : shifted(word);
      if (tag == burst_tag && chan >= 0) begin
        scw_dpi_chan_burst(chan, burst_kind, burst_words, burst_ebn0);
        burst_done = 1;
        bursts++;
      end
      if (noiseless || chan < 0) begin
        entry.llr   = clean_llr(line_word);
        entry.valid = 1;
      end else begin
        entry.valid = scw_dpi_chan_word(chan, line_word, entry.llr) != 0;
      end
      foreach (erasures[n]) begin
        longint offset;
        offset = tag - erasures[n].first;
        if (offset < 0 || offset >= erasures[n].words) continue;
        if (erasures[n].keep_word5 && offset % NUM_PHASES == NUM_PHASES - 1) continue;
        for (int i = 0; i < erasures[n].llrs && i < WORD_BITS; i++) begin
          logic signed [LLR_W-1:0] value;
          value = entry.llr[LLR_W*i+:LLR_W];
          if (!erasures[n].negate) value = '0;
          else if (erasures[n].magnitude == 0) value = -value;
          else if (value < 0) value = LLR_W'(erasures[n].magnitude);
          else value = -LLR_W'(erasures[n].magnitude);
          entry.llr[LLR_W*i+:LLR_W] = value;
        end
        erases++;
      end
    end
    previous = word_valid ? word : '0;
    previous_tag = word_valid ? tag : -1;
    pipe.push_back(entry);

    if (pipe.size() > delay) begin
      entry = pipe.pop_front();
      rx_llr         <= entry.llr;
      rx_valid       <= entry.valid;
      rx_tag         <= entry.tag;
      rx_end_tag     <= entry.end_tag;
      rx_frame_start <= entry.frame_start;
      rx_source      <= entry.source;
      words_out++;
    end
  end

endmodule
