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
    input int offset,
    input int early_stop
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
  import "DPI-C" function int scw_dpi_rx_stop_count(
    input int h,
    input int proc
  );
  import "DPI-C" function longint scw_dpi_rx_reads(input int h);
  import "DPI-C" function longint scw_dpi_rx_updates(input int h);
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
  import "DPI-C" function int scw_dpi_rx_arm_hold(
    input int h,
    input int index,
    output int slot,
    output longint vote,
    output longint arrival
  );
  import "DPI-C" function int scw_dpi_rx_armed(
    input int h,
    input longint cycle,
    input int entry_delay,
    output int defined
  );
  import "DPI-C" function longint scw_dpi_rx_words(input int h);
  import "DPI-C" function int scw_dpi_rx_frame_trusted(
    input int     h,
    input longint number
  );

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
    int unsigned     frame_blocks[longint];
    bit              placed_marked[longint];
    bit              placed_intact[longint];
    longint          first_seq[longint];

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
      // A gap that the corrupt marked blocks before it may cover takes no
      // allowance. It passes while an allowance is open, because the frames
      // of a loss or reset window have no model verdict to place their
      // blocks by, and is otherwise judged against the model's blocks at the
      // end.
      if (seq > next_seq) begin
        if (seq - next_seq <= marked_since && (!started || gaps_allowed > 0)) begin
          next_seq = seq;
        end else if (!started) begin
          lost_allowed += seq - next_seq;
          startup_lost = seq - next_seq;
        end else if (seq - next_seq > marked_since && gaps_allowed > 0) begin
          lost_allowed += seq - next_seq;
          gaps_allowed--;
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
    // after rst_n never meet those of the one before. A place key adds the
    // block slot, which takes six bits.
    function longint frame_key(int model, longint frame_number);
      return (longint'(model) <<< 40) + frame_number;
    endfunction

    function void split_key(longint key, output int model, output longint frame_number);
      model = int'(key >>> 40);
      frame_number = key & 64'hff_ffff_ffff;
    endfunction

    function longint place_key(longint key, int slot);
      return (key <<< 6) + slot;
    endfunction

    // Every model block is kept by frame and block slot as well
    function void add_model(block_t data, bit tuser, int model, longint frame_number, int slot);
      int unsigned seq;
      bit          framed;
      longint      key;
      longint      place;
      key = frame_key(model, frame_number);
      if (!frame_blocks.exists(key)) frame_blocks[key] = 0;
      frame_blocks[key]++;

      // A block whose header still frames keeps its sequence number even
      // when its payload is corrupt
      framed = block_seq(data, seq);
      place = place_key(key, slot);
      placed_marked[place] = tuser;
      placed_intact[place] = 0;
      if (framed && sent.exists(seq)) begin
        model_frame[seq] = key;
        model_slot[seq] = slot;
        placed_intact[place] = sent[seq] == data;
      end
    endfunction

    // Overhead trust of a model frame as the model decided it: 1 trusted,
    // 0 untrusted, -1 when the model has not judged the whole frame or the
    // frame delivers nothing (a priming or invalid frame)
    function int trust(longint key);
      int     model;
      longint frame_number;
      split_key(key, model, frame_number);
      return scw_dpi_rx_frame_trusted(model, frame_number);
    endfunction

    // Sequence number of block slot 0 of every model frame that can be
    // placed. A transmitter fills the block slots of a frame from slot 0 in
    // sequence order, so a model block with sequence number s in slot b puts
    // slot 0 at s - b. Under a trusted overhead the model delivers every
    // sent block of the frame, so the frame's model blocks count its sent
    // blocks and place its neighbours, across frames that deliver nothing.
    function void place_frames();
      longint first_key[longint];
      longint last_key[longint];
      bit     changed;
      first_seq.delete();
      foreach (model_frame[seq])
        if (!first_seq.exists(model_frame[seq]))
          first_seq[model_frame[seq]] = longint'(seq) - longint'(model_slot[seq]);

      // Frames of each model from its first to its last model block
      foreach (frame_blocks[key]) begin
        longint model = key >>> 40;
        if (!first_key.exists(model)) first_key[model] = key;
        last_key[model] = key;
      end

      changed = 1;
      while (changed) begin
        changed = 0;
        foreach (first_key[model])
          for (longint frame = first_key[model]; frame < last_key[model]; frame++) begin
            if (trust(frame) != 1) continue;
            if (first_seq.exists(frame) && !first_seq.exists(frame + 1)) begin
              first_seq[frame+1] = first_seq[frame] + longint'(blocks_of(frame));
              changed = 1;
            end
            if (!first_seq.exists(frame) && first_seq.exists(frame + 1)) begin
              first_seq[frame] = first_seq[frame+1] - longint'(blocks_of(frame));
              changed = 1;
            end
          end
      end
    endfunction

    function int unsigned blocks_of(longint key);
      return frame_blocks.exists(key) ? frame_blocks[key] : 0;
    endfunction

    // Model frame and block slot that sent block seq was framed into. The
    // frame is the one whose slot 0 is the last at or before seq, when a
    // later model block of the same frame, the next frame's slot 0 or the
    // frame's own trusted count bounds it.
    function bit place_block(int unsigned seq, output longint key, output int slot);
      key  = -1;
      slot = -1;
      if (model_frame.exists(seq)) begin
        key  = model_frame[seq];
        slot = model_slot[seq];
        return 1;
      end
      // Block slots of a frame fit the six bits that a place key gives them
      foreach (first_seq[frame]) begin
        longint offset;
        longint later;
        bit     bounded;
        offset = longint'(seq) - first_seq[frame];
        if (offset < 0 || offset >= 64) continue;
        bounded = 0;
        for (later = longint'(seq) + 1; later < first_seq[frame] + 64; later++)
          if (model_frame.exists(32'(later)) && model_frame[32'(later)] == frame) bounded = 1;
        if (!bounded && first_seq.exists(frame + 1) && ((frame + 1) >>> 40) == (frame >>> 40))
        begin
          if (longint'(seq) >= first_seq[frame+1]) continue;
        end else if (!bounded &&
                     (trust(frame) != 1 || offset >= longint'(blocks_of(frame)))) begin
          continue;
        end
        key  = frame;
        slot = int'(offset);
        return 1;
      end
      return 0;
    endfunction

    // Judges the held gaps once the model's blocks around them are known.
    // A missing block is placed in its model frame and block slot. It is
    // stood for when the model delivered a corrupt marked block in that slot,
    // and only as many blocks as the design delivered corrupt and marked in
    // the gap can be. It is left out when the model delivered the frame but
    // nothing in that slot, and did not trust the frame's overhead
    // (Functional Specification, section 5.4). Every other missing block is
    // lost.
    function void settle();
      if (held.size() > 0) place_frames();
      while (held.size() > 0) begin
        block_gap_t  gap;
        int unsigned size;
        int unsigned dropped;
        int unsigned stood;
        int unsigned missing;
        gap = held.pop_front();
        size = gap.last - gap.first + 1;
        dropped = 0;
        stood = 0;
        for (longint seq = longint'(gap.first); seq <= longint'(gap.last); seq++) begin
          longint key;
          int     slot;
          string  verdict;
          if (!place_block(32'(seq), key, slot)) begin
            verdict = "not placed in a model frame";
          end else begin
            longint place;
            int     trusted;
            int     model;
            longint frame_number;
            split_key(key, model, frame_number);
            place   = place_key(key, slot);
            trusted = trust(key);
            verdict = $sformatf("model %0d frame %0d slot %0d, overhead %0s, ", model,
                                frame_number, slot, trusted == 1 ? "trusted" :
                                trusted == 0 ? "untrusted" : "not judged or delivering nothing");
            if (placed_marked.exists(place)) begin
              if (placed_marked[place] && !placed_intact[place]) begin
                stood++;
                verdict = {verdict, "model block corrupt and marked"};
              end else begin
                verdict = {verdict, "model block delivered"};
              end
            end else if (trusted == 0) begin
              dropped++;
              verdict = {verdict, "left out by the model"};
            end else begin
              verdict = {verdict, "no model block"};
            end
          end
          $display("sb: block %0d missing, %0s", seq, verdict);
        end
        if (stood > gap.stand_ins) stood = gap.stand_ins;
        missing = size - dropped - stood;
        lost_untrusted += dropped;
        if (dropped != 0)
          $display("sb: cycle %0d %0d of blocks %0d to %0d left out under an untrusted overhead",
                   gap.cycle, dropped, gap.first, gap.last);
        if (missing != 0) begin
          lost += missing;
          errors++;
          $error("sb: cycle %0d %0d of blocks %0d to %0d lost, %0d stood for by corrupt marked blocks of %0d delivered",
                 gap.cycle, missing, gap.first, gap.last, stood, gap.stand_ins);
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
