// ============================================================================
// tb_pkg.sv : testbench types, C imports and block scoreboard
// ============================================================================

package tb_pkg;

  import scw_pkg::*;

  typedef bit [CLIENT_W-1:0] block_t;

  localparam int LLR_BITS = WORD_BITS * LLR_W;

  typedef bit [WORD_BITS-1:0] line_word_t;
  typedef bit [LLR_BITS-1:0] llr_bits_t;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  import "DPI-C" function void scw_dpi_free(input int h);
  import "DPI-C" function int scw_dpi_prof_reference(
    input int id,
    input int rate,
    input int z
  );
  import "DPI-C" function void scw_dpi_prof_clear(
    input int id,
    input int rows
  );
  import "DPI-C" function void scw_dpi_prof_set(
    input int id,
    input int m,
    input int j,
    input int c,
    input int nz,
    input int shift
  );
  import "DPI-C" function void scw_dpi_prof_get(
    input  int id,
    input  int m,
    input  int j,
    input  int c,
    output int nz,
    output int shift
  );
  import "DPI-C" function int scw_dpi_prof_rows(input int id);
  import "DPI-C" function void scw_dpi_prof_set_memory(
    input int id,
    input int memory
  );
  import "DPI-C" function int scw_dpi_prof_memory(input int id);
  import "DPI-C" function int scw_dpi_prof_cause(
    input int id,
    input int z
  );

  import "DPI-C" function int scw_dpi_tx_new(input int z);
  import "DPI-C" function void scw_dpi_tx_set_slot(
    input int h,
    input int slot,
    input int id,
    input int valid
  );
  import "DPI-C" function void scw_dpi_tx_start(
    input int h,
    input longint cycle,
    input int slot
  );
  import "DPI-C" function void scw_dpi_tx_reset(input int h);
  import "DPI-C" function void scw_dpi_tx_block(
    input int h,
    input longint cycle,
    input bit [CLIENT_W-1:0] data
  );
  import "DPI-C" function int scw_dpi_tx_arm(
    input int h,
    input longint cycle,
    input int slot,
    input int lead
  );
  import "DPI-C" function int scw_dpi_tx_arm_write(
    input int h,
    input longint setup,
    input int slot,
    input int lead
  );
  import "DPI-C" function int scw_dpi_tx_word(
    input int h,
    input longint cycle,
    output bit [WORD_BITS-1:0] data
  );
  import "DPI-C" function void scw_dpi_tx_status(
    input int h,
    input longint cycle,
    output int run,
    output int slot,
    output int pending,
    output int countdown,
    output int chain_frames
  );
  import "DPI-C" function longint scw_dpi_tx_blocks(input int h);
  import "DPI-C" function int scw_dpi_tx_in_use(
    input int     h,
    input longint cycle
  );

  import "DPI-C" function int scw_dpi_chan_new(
    input int z,
    input real rate,
    input real ebn0_db,
    input longint seed
  );
  import "DPI-C" function void scw_dpi_chan_set_ebn0(
    input int  h,
    input real ebn0_db
  );
  import "DPI-C" function void scw_dpi_chan_burst(
    input int  h,
    input int  kind,
    input int  words,
    input real ebn0_db
  );
  import "DPI-C" function void scw_dpi_chan_minus32(
    input int h,
    input int enable
  );
  import "DPI-C" function int scw_dpi_chan_word(
    input int h,
    input bit [WORD_BITS-1:0] line,
    output bit [LLR_BITS-1:0] llr
  );

  import "DPI-C" function int scw_dpi_rx_new(
    input int z,
    input int n_proc
  );
  import "DPI-C" function void scw_dpi_rx_set_slot(
    input int h,
    input int slot,
    input int id,
    input int valid
  );
  import "DPI-C" function void scw_dpi_rx_set_dec(
    input int h,
    input longint in_word,
    input int iters,
    input int offset
  );
  import "DPI-C" function void scw_dpi_rx_push(
    input int h,
    input bit [LLR_BITS-1:0] llr,
    input int valid
  );
  import "DPI-C" function void scw_dpi_rx_reset(input int h);
  import "DPI-C" function void scw_dpi_rx_push_at(
    input int h,
    input longint cycle,
    input bit [LLR_BITS-1:0] llr,
    input int valid
  );
  import "DPI-C" function void scw_dpi_rx_reset_at(
    input int h,
    input longint cycle
  );
  import "DPI-C" function void scw_dpi_rx_count_at(
    input int h,
    input int word,
    input longint cycle,
    input longint amount
  );
  import "DPI-C" function void scw_dpi_rx_snapshot(
    input int h,
    input longint cycle,
    input int clear
  );
  import "DPI-C" function int scw_dpi_rx_snap_count(input int h);
  import "DPI-C" function longint scw_dpi_rx_snap_counter(
    input int h,
    input int index,
    input int word
  );
  import "DPI-C" function longint scw_dpi_rx_snap_hist(
    input int h,
    input int index,
    input int bin
  );
  import "DPI-C" function int scw_dpi_rx_pop(
    input int h,
    output bit [CLIENT_W-1:0] data,
    output int marked,
    output int at_risk,
    output longint frame_number,
    output int block
  );
  import "DPI-C" function longint scw_dpi_rx_counter(
    input int h,
    input int word
  );
  import "DPI-C" function longint scw_dpi_rx_hist(
    input int h,
    input int bin
  );
  import "DPI-C" function int scw_dpi_rx_status(input int h);
  import "DPI-C" function int scw_dpi_rx_errors(input int h);
  import "DPI-C" function int scw_dpi_rx_errors_between(
    input int h,
    input longint from_cycle,
    input longint to_cycle
  );
  import "DPI-C" function longint scw_dpi_rx_frames(input int h);
  import "DPI-C" function int scw_dpi_rx_frame(
    input int h,
    input longint number,
    output int slot,
    output int valid,
    output int deliver,
    output int lock_start,
    output longint closing_cycle,
    output int blocks
  );
  import "DPI-C" function int scw_dpi_rx_in_use(
    input int h,
    input longint cycle,
    input int entry_delay,
    output int defined
  );
  import "DPI-C" function longint scw_dpi_rx_exit_cycle(
    input int h,
    input longint number,
    input int pos,
    input int entry_delay
  );
  import "DPI-C" function int scw_dpi_rx_frame_rows(
    input int h,
    input longint number
  );
  import "DPI-C" function longint scw_dpi_rx_last_cycle(input int h);
  import "DPI-C" function int scw_dpi_rx_arms(input int h);
  import "DPI-C" function int scw_dpi_rx_arm(
    input int h,
    input int index,
    output int slot,
    output longint after
  );
  import "DPI-C" function longint scw_dpi_rx_words(input int h);

  localparam int BURST_ZERO = 1;
  localparam int BURST_NOISE = 2;
  localparam int BURST_GAP = 3;

  // --------------------------------------------------------------------------
  // Testbench helpers in C
  // --------------------------------------------------------------------------
  import "DPI-C" function int tb_prof_entry(
    input int id,
    input int m,
    input int j,
    input int c
  );
  import "DPI-C" function longint tb_align_word();
  import "DPI-C" function void tb_synd_init(input int z);
  import "DPI-C" function void tb_synd_set_slot(
    input int slot,
    input int id
  );
  import "DPI-C" function void tb_synd_restart();
  import "DPI-C" function void tb_synd_word(input bit [WORD_BITS-1:0] data);
  import "DPI-C" function longint tb_synd_count(input int which);
  import "DPI-C" function int tb_frame_slots(
    input int rows,
    input int z
  );
  import "DPI-C" function int tb_last_slots(
    input int rows,
    input int memory,
    input int z
  );

  // --------------------------------------------------------------------------
  // Block payload
  // --------------------------------------------------------------------------
  // Words 0 and 1 carry the sequence number and its complement, so a
  // delivered block names its own place in the sent order.
  function automatic block_t make_block(int unsigned seq, ref longint unsigned state);
    block_t data;
    for (int word = 1; word < CLIENT_W / 64; word++) begin
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      data[64*word+:64] = state;
    end
    data[31:0]  = seq;
    data[63:32] = ~seq;
    return data;
  endfunction

  function automatic bit block_seq(block_t data, output int unsigned seq);
    seq = data[31:0];
    return data[63:32] == ~data[31:0];
  endfunction

  // --------------------------------------------------------------------------
  // Ordered delivery scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned     first;
    int unsigned     last;
    int unsigned     stand_ins;
    longint unsigned cycle;
  } block_gap_t;

  class block_scoreboard;
    block_t          sent[int unsigned];
    longint unsigned sent_cycle[int unsigned];
    longint unsigned out_cycle[int unsigned];
    int unsigned     num_sent;
    int unsigned     next_seq;
    bit              started;
    int              gaps_allowed;
    int unsigned     delivered;
    int unsigned     marked;
    int unsigned     lost;
    int unsigned     lost_allowed;
    int unsigned     startup_lost;
    int unsigned     lost_untrusted;
    int unsigned     duplicated;
    int unsigned     corrupt_unmarked;
    int unsigned     corrupt_marked;
    int unsigned     marked_since;
    int unsigned     errors;

    // Gaps outside the allowances wait for the model's deliveries around
    // them, which name the model frame and block slot of each delivered block
    block_gap_t      held[$];
    longint          model_frame[int unsigned];
    int              model_slot[int unsigned];
    bit              model_intact[int unsigned];
    int unsigned     frame_blocks[longint];
    int unsigned     frame_marked[longint];

    function new();
      num_sent = 0;
      next_seq = 0;
      started = 0;
      gaps_allowed = 0;
      delivered = 0;
      marked = 0;
      lost = 0;
      lost_allowed = 0;
      lost_untrusted = 0;
      startup_lost = 0;
      duplicated = 0;
      corrupt_unmarked = 0;
      corrupt_marked = 0;
      marked_since = 0;
      errors = 0;
    endfunction

    function void add_sent(block_t data, longint unsigned cycle);
      int unsigned seq;
      void'(block_seq(data, seq));
      sent[seq] = data;
      sent_cycle[seq] = cycle;
      num_sent++;
    endfunction

    // A gap opened here may drop any number of blocks once, for a reset
    // window or the priming frame after a lock.
    function void allow_gap();
      gaps_allowed++;
    endfunction

    function void add_received(block_t data, bit tuser, longint unsigned cycle);
      int unsigned seq;
      bit          framed;
      framed = block_seq(data, seq);
      delivered++;
      if (tuser) marked++;

      // A corrupt marked block stands for at most one sent block, and an
      // idle slot delivered marked from an untrusted overhead for none.
      if (!framed || !sent.exists(seq) || sent[seq] != data) begin
        if (tuser) begin
          // Its cycle stands for the block it replaces until that block
          // itself arrives
          if (started && !out_cycle.exists(next_seq + marked_since))
            out_cycle[next_seq+marked_since] = cycle;
          corrupt_marked++;
          marked_since++;
        end else begin
          corrupt_unmarked++;
          errors++;
          $error("sb: cycle %0d unmarked corrupt block (expected seq %0d)", cycle, next_seq);
        end
        return;
      end

      // Order
      if (started && seq < next_seq) begin
        duplicated++;
        errors++;
        $error("sb: cycle %0d block %0d again or out of order (expected %0d)", cycle, seq,
               next_seq);
        return;
      end
      if (seq > next_seq && seq - next_seq <= marked_since) begin
        next_seq = seq;
      end
      if (seq > next_seq) begin
        if (!started || gaps_allowed > 0) begin
          lost_allowed += seq - next_seq;
          if (started) gaps_allowed--;
          else startup_lost = seq - next_seq;
        end else begin
          block_gap_t gap;
          gap.first = next_seq;
          gap.last = seq - 1;
          gap.stand_ins = marked_since;
          gap.cycle = cycle;
          held.push_back(gap);
        end
      end
      started = 1;
      out_cycle[seq] = cycle;
      next_seq = seq + 1;
      marked_since = 0;
    endfunction

    // Frame keys carry the model handle, so that frames of a model made
    // after rst_n never meet those of the one before
    function void add_model(block_t data, bit tuser, int model, longint frame_number, int slot);
      int unsigned seq;
      bit          framed;
      longint      key;
      key = (longint'(model) <<< 40) + frame_number;
      if (!frame_blocks.exists(key)) begin
        frame_blocks[key] = 0;
        frame_marked[key] = 0;
      end
      frame_blocks[key]++;
      if (tuser) frame_marked[key]++;

      // A block whose header still frames keeps its sequence number even
      // when its payload is corrupt
      framed = block_seq(data, seq);
      if (framed && sent.exists(seq)) begin
        model_frame[seq] = key;
        model_slot[seq] = slot;
        model_intact[seq] = sent[seq] == data;
      end
    endfunction

    // Every selected block of a frame with an untrusted overhead is marked
    function bit untrusted(longint key);
      return frame_blocks.exists(key) && frame_blocks[key] == frame_marked[key];
    endfunction

    function string neighbour(int unsigned seq);
      return $sformatf("block %0d in model frame %0d slot %0d, %0s, frame %0d of %0d marked",
                       seq, model_frame[seq] & 40'hff_ffff_ffff, model_slot[seq],
                       model_intact[seq] ? "intact" : "corrupt", frame_marked[model_frame[seq]],
                       frame_blocks[model_frame[seq]]);
    endfunction

    // A missing block is left out when the model left it out too and it lies
    // in a frame with an untrusted overhead, where its block slot was not
    // selected by its decoded map bit. A transmitter fills the block slots of
    // a frame from slot 0 in sequence order, so a delivered block with
    // sequence number s in slot b puts slot 0 of its frame at s - b. The
    // block lies in the frame of the nearest later delivery when it is at or
    // after that frame's slot 0, and otherwise in the frame of the nearest
    // earlier delivery when the two frames are adjacent. When frames lie
    // between them, every frame it may lie in must be untrusted.
    function bit untrusted_drop(int unsigned seq, output string why);
      int unsigned earlier;
      int unsigned later;
      bit          has_earlier;
      bit          has_later;
      int unsigned last_index;
      longint      first_key;
      longint      last_key;
      why = "";
      if (model_frame.exists(seq)) begin
        why = "the model delivered it";
        return 0;
      end
      // Searched by hand, because the simulator's prev() and next() find
      // nothing from an index that the array does not hold
      has_earlier = 0;
      has_later = 0;
      for (longint index = longint'(seq) - 1; index >= 0 && !has_earlier; index--)
        if (model_frame.exists(32'(index))) begin
          earlier = 32'(index);
          has_earlier = 1;
        end
      if (model_frame.last(last_index) != 0)
        for (longint index = longint'(seq) + 1; index <= longint'(last_index) && !has_later;
             index++)
          if (model_frame.exists(32'(index))) begin
            later = 32'(index);
            has_later = 1;
          end
      if (has_earlier) why = {"after ", neighbour(earlier)};
      if (has_later) why = {why, has_earlier ? ", before " : "before ", neighbour(later)};
      if (!has_later) return 0;
      if (longint'(seq) >= longint'(later) - longint'(model_slot[later]))
        return untrusted(model_frame[later]);
      if (!has_earlier) return 0;
      first_key = model_frame[earlier];
      last_key = model_frame[later] - 1;
      if ((first_key >>> 40) != (last_key >>> 40) || first_key > last_key) return 0;
      for (longint key = first_key; key <= last_key; key++) if (!untrusted(key)) return 0;
      return 1;
    endfunction

    // Judges the held gaps once the model's deliveries around them are known.
    // The corrupt marked blocks that the design delivered inside a gap stand
    // for as many of its blocks, so only the rest of the blocks that were not
    // left out count as lost.
    function void settle();
      while (held.size() > 0) begin
        block_gap_t  gap;
        int unsigned size;
        int unsigned dropped;
        int unsigned missing;
        gap = held.pop_front();
        size = gap.last - gap.first + 1;
        dropped = 0;
        for (longint seq = longint'(gap.first); seq <= longint'(gap.last); seq++) begin
          string why;
          bit    left_out;
          left_out = untrusted_drop(32'(seq), why);
          if (left_out) dropped++;
          $display("sb: block %0d missing, %0s%0s", seq, left_out ? "left out, " : "", why);
        end
        missing = size - dropped > gap.stand_ins ? size - dropped - gap.stand_ins : 0;
        lost_untrusted += dropped;
        if (dropped != 0)
          $display("sb: cycle %0d %0d of blocks %0d to %0d left out under an untrusted overhead",
                   gap.cycle, dropped, gap.first, gap.last);
        if (missing != 0) begin
          lost += missing;
          errors++;
          $error("sb: cycle %0d %0d of blocks %0d to %0d lost, %0d corrupt blocks stood for others",
                 gap.cycle, missing, gap.first, gap.last, gap.stand_ins);
        end
      end
    endfunction

    function void report();
      settle();
      $display("sb: sent %0d delivered %0d marked %0d lost %0d dup %0d", num_sent, delivered,
               marked, lost, duplicated);
      $display("sb: %0d lost before the first delivery and %0d in allowed gaps", startup_lost,
               lost_allowed - startup_lost);
      $display("sb: %0d left out under an untrusted overhead, as by the model", lost_untrusted);
      $display("sb: corrupt marked %0d unmarked %0d errors %0d", corrupt_marked, corrupt_unmarked,
               errors);
    endfunction
  endclass

endpackage
