-- ============================================================================
-- window.m : receive entry and window pipeline, slot by slot
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule choices
-- ----------------------------------------------------------------------------
-- One step is one slot of six cycles. A frame is four positions, and a
-- memory-M frame ends with positions 4-M to 3 as termination positions. The
-- entry delay of three slots is kept as specified, so the AW result of the
-- next frame is known as position 4-M enters. A position is judged when the
-- row block three positions later leaves the window, one slot after it
-- entered, so the overhead in position 0 is voted as position 3 leaves. The
-- arm becomes visible three slots after the vote, seven slots after word 0
-- of the voting frame entered. As in the design at 47 of 48 slots, an arm
-- from countdown 2 then comes in time for the target's entry but one or two
-- slots late for rule 5 on the frame before, and countdown 3 is the smallest
-- that serves both.

const
  POSITIONS     : 4;
  ENTRY_DELAY   : 3;
  WINDOW        : 1;
  VERDICT_LAG   : 3;
  DEFRAMER      : 1;
  ARM_DELAY     : 3;
  LEAD_MIN      : 6;
  LEAD_MAX      : 7;
  INDEX_MOD     : 9;
  CHAIN_MIN_M2  : 11;
  CHAIN_MIN_M3  : 12;

  -- Slot 0 holds a memory-2 profile and slot 1 a memory-3 profile, so every
  -- switch changes the memory. A reload keeps the memory of its slot.
  MEMORY_SLOT0  : 2;
  MEMORY_SLOT1  : 3;
  SEQ_MOD       : 4;
  FRAMES        : 3;

  -- Announcements of one switch that the line may erase while the design
  -- still promises no loss. More erasures excuse the frame before the
  -- target when its termination positions enter as data.
  SPARE         : 1;

  -- Age of a position, in slots since the aligner delivered it.
  AGE_ENTRY     : ENTRY_DELAY;
  AGE_VOTE      : ENTRY_DELAY + VERDICT_LAG + WINDOW;
  AGE_LAST      : ENTRY_DELAY + POSITIONS - 1 + VERDICT_LAG + WINDOW + DEFRAMER;

  -- An arm waiting out its delay is cleared on loss of lock with the
  -- visible arm when true.
  ARM_PIPE_CLEARED : true;

  -- The entry decision reads the slot valid bits one slot before word 0
  -- claims the slot when true. The specification states no such stage.
  DECIDE_AHEAD  : false;

  -- The line may miss an AW, corrupt an overhead and drop lock when true.
  LINE_FAULTS   : true;

  -- 0: an arm for a frame that has already entered is an unexpected message
  -- 1: it stays visible until its index comes round, as the text reads
  -- 2: it is dropped when it forms
  LATE_ARM_RULE : 0;

  -- 0: every agreeing announcement after the third arms the target again
  -- 1: an armed pair ignores its announcements until another pair replaces
  --    it, or a flush
  -- 2: as 1, and a pair ends when the vote reaches the frame at its target
  --    index, before that frame's own announcement is counted
  PAIR_RULE     : 2;

type
  slot_t    : 0..1;
  memory_t  : 2..3;
  index_t   : 0..INDEX_MOD-1;
  lead_t    : LEAD_MIN..LEAD_MAX;
  count_t   : 0..LEAD_MAX;
  chain_t   : 0..CHAIN_MIN_M3 - LEAD_MIN;
  missed_t  : 0..SPARE + 1;
  seq_t     : 0..SEQ_MOD-1;
  vote_t    : 0..3;
  phase_t   : 0..POSITIONS-1;
  delay_t   : 0..ARM_DELAY;
  frame_i   : 0..FRAMES-1;
  count_f   : 0..FRAMES;

  frame_t : record
    -- as sent
    slot      : slot_t;
    first     : boolean;
    last      : boolean;
    countdown : count_t;
    target    : slot_t;
    seq       : seq_t;
    hit       : boolean;
    -- as entered
    entered   : boolean;
    valid     : boolean;
    prime     : boolean;
    rx_slot   : slot_t;
    start     : boolean;
    term      : boolean;
    armed     : boolean;
    arm_slot  : slot_t;
    vote_at   : index_t;
    good      : boolean;
    tail_good : boolean;
    excused   : boolean;
  end;

var
  -- registers
  slot_valid  : array [slot_t] of boolean;
  load_busy   : boolean;
  load_slot   : slot_t;
  valid_seen  : array [slot_t] of boolean;

  -- TX source
  tx_slot     : slot_t;
  tx_frames   : chain_t;
  arm_req     : boolean;
  arm_slot    : slot_t;
  arm_lead    : lead_t;
  tx_count    : count_t;
  tx_target   : slot_t;
  seq_next    : seq_t;
  tx_ahead    : frame_t;

  -- positions in flight, oldest frame first
  frames      : array [frame_i] of frame_t;
  used        : count_f;
  phase       : phase_t;

  -- receive control
  rx_lock     : boolean;
  prev_valid  : boolean;
  prev_slot   : slot_t;
  vote_count  : vote_t;
  vote_slot   : slot_t;
  vote_index  : index_t;
  pipe        : delay_t;
  pipe_slot   : slot_t;
  pipe_index  : index_t;
  rx_arm      : boolean;
  rx_arm_slot : slot_t;
  rx_arm_index: index_t;
  missed      : missed_t;

  -- checker
  owner_fault : boolean;
  claim_fault : boolean;
  delivered   : boolean;

-- ----------------------------------------------------------------------------
-- Position ages
-- ----------------------------------------------------------------------------
-- Position 0 of the newest frame has age phase, and every older frame is
-- POSITIONS slots older.
function age0(i : frame_i) : 0..AGE_LAST + POSITIONS;
begin
  return phase + POSITIONS * (used - 1 - i);
end;

function in_window(i : frame_i) : boolean;
begin
  if !frames[i].entered then return false; endif;
  return frames[i].valid & age0(i) >= AGE_ENTRY & age0(i) <= AGE_LAST;
end;

function memory_of(s : slot_t) : memory_t;
begin
  if s = 0 then return MEMORY_SLOT0; endif;
  return MEMORY_SLOT1;
end;

function chain_min(s : slot_t) : 0..CHAIN_MIN_M3;
begin
  if memory_of(s) = 3 then return CHAIN_MIN_M3; endif;
  return CHAIN_MIN_M2;
end;

function tx_in_use(s : slot_t) : boolean;
begin
  return tx_slot = s | (arm_req & arm_slot = s) | (tx_count > 0 & tx_target = s);
end;

function rx_in_use(s : slot_t) : boolean;
begin
  for i : frame_i do
    if i < used then
      if in_window(i) & frames[i].rx_slot = s then return true; endif;
    endif;
  endfor;
  if rx_arm & rx_arm_slot = s then return true; endif;
  if pipe > 0 & pipe_slot = s then return true; endif;
  return false;
end;

-- ----------------------------------------------------------------------------
-- Announcements erased since the last frame without one
-- ----------------------------------------------------------------------------
procedure count_vote(f : frame_t; counted : boolean);
begin
  if f.countdown = 0 then
    missed := 0;
  elsif !counted & missed <= SPARE then
    missed := missed + 1;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Order check, sequence numbers relative to the next frame due
-- ----------------------------------------------------------------------------
procedure advance(k : seq_t);
begin
  for i : frame_i do
    if i < used then
      frames[i].seq := (frames[i].seq + SEQ_MOD - k) % SEQ_MOD;
    endif;
  endfor;
  tx_ahead.seq := (tx_ahead.seq + SEQ_MOD - k) % SEQ_MOD;
  seq_next := (seq_next + SEQ_MOD - k) % SEQ_MOD;
end;

-- Frame indices relative to the frame entering next
procedure next_index();
begin
  if vote_count > 0 then
    vote_index := (vote_index + INDEX_MOD - 1) % INDEX_MOD;
  endif;
  if pipe > 0 then
    pipe_index := (pipe_index + INDEX_MOD - 1) % INDEX_MOD;
  endif;
  if rx_arm then
    rx_arm_index := (rx_arm_index + INDEX_MOD - 1) % INDEX_MOD;
  endif;
  for i : frame_i do
    if i < used then
      if frames[i].entered & frames[i].countdown > 0 then
        frames[i].vote_at := (frames[i].vote_at + INDEX_MOD - 1) % INDEX_MOD;
      endif;
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- TX source: one frame per four slots at the aligner
-- ----------------------------------------------------------------------------
-- The TX builds each frame one frame ahead of the aligner, so that its
-- commit to a new slot comes before the last old frame enters.
procedure build_frame();
var
  f     : frame_t;
  count : count_t;
begin
  if tx_count = 1 then
    tx_slot   := tx_target;
    tx_frames := 0;
    tx_count  := 0;
    undefine tx_target;
  endif;

  count := 0;
  if tx_count > 1 then
    count := tx_count - 1;
  elsif arm_req then
    count     := arm_lead;
    tx_target := arm_slot;
    arm_req   := false;
    undefine arm_slot;
    undefine arm_lead;
  endif;
  tx_count := count;

  undefine f;
  f.slot      := tx_slot;
  f.first     := tx_frames = 0;
  f.last      := count = 1;
  f.countdown := count;
  if count > 0 then f.target := tx_target; endif;
  f.seq       := seq_next;
  f.entered   := false;
  seq_next    := (seq_next + 1) % SEQ_MOD;
  -- The count stops where every lead passes the arm rule.
  if tx_frames < CHAIN_MIN_M3 - LEAD_MIN then tx_frames := tx_frames + 1; endif;
  tx_ahead := f;
end;

procedure send_frame(hit : boolean);
begin
  assert used < FRAMES "too many frames in flight";
  frames[used] := tx_ahead;
  frames[used].hit := hit;
  used := used + 1;
  build_frame();
end;

-- ----------------------------------------------------------------------------
-- Window entry of word 0, rules 1 to 4
-- ----------------------------------------------------------------------------
procedure enter(i : frame_i);
var
  armed     : boolean;
  arm_match : boolean;
  valid     : boolean;
begin
  alias f : frames[i] do
    armed := rx_arm & rx_arm_index = 0;
    arm_match := false;
    if f.hit then
      f.rx_slot := f.slot;
    elsif armed then
      f.rx_slot := rx_arm_slot;
    else
      f.rx_slot := prev_slot;
    endif;
    if armed then
      arm_match := rx_arm_slot = f.slot;
      rx_arm := false;
      undefine rx_arm_slot;
      undefine rx_arm_index;
    endif;

    if DECIDE_AHEAD then
      valid := valid_seen[f.rx_slot];
    else
      valid := slot_valid[f.rx_slot];
    endif;
    if valid & !slot_valid[f.rx_slot] then
      claim_fault := true;
    endif;

    f.entered := true;
    f.valid   := valid;
    f.prime   := !prev_valid;
    f.start   := false;
    if f.valid & !f.prime then
      f.start := f.rx_slot != prev_slot;
    endif;
    f.term := false;
    if f.countdown > 0 then
      f.vote_at := f.countdown;
    endif;

    -- context against what the TX sent
    f.tail_good := f.rx_slot = f.slot;
    f.good      := f.tail_good & f.start = f.first;
    f.excused   := false;
    if i > 0 then
      if frames[i-1].entered then
        if !f.start & !frames[i-1].tail_good then f.good := false; endif;
        if frames[i-1].excused then f.excused := !f.good; endif;
      endif;
    endif;
    if !f.good & !f.hit & f.first & !arm_match then
      f.excused := true;
    endif;

    if !f.valid then
      assert f.excused | f.prime "frame of a valid slot entered invalid";
    endif;

    -- A chain start that follows a valid frame, with at most the spare of
    -- its announcements erased so far, must meet its own arm.
    if f.first & prev_valid & missed <= SPARE then
      assert arm_match "announced switch entered without its arm";
    endif;

    prev_valid := f.valid;
    prev_slot  := f.rx_slot;
  endalias;
  next_index();
end;

-- ----------------------------------------------------------------------------
-- Rule 5 as position 4-M enters, from the AW result of the next frame
-- ----------------------------------------------------------------------------
-- Termination positions that enter as data lose the frame's last-frame CRC
-- and block map, so the frame is decoded in a wrong context. That is
-- excused only when more announcements were erased than the spare.
procedure terminate(i : frame_i);
var
  next_slot : slot_t;
begin
  alias f : frames[i] do
    if i + 1 < used then
      alias n : frames[i+1] do
        if n.hit then
          next_slot := n.slot;
        elsif rx_arm & rx_arm_index = 0 then
          next_slot := rx_arm_slot;
        else
          next_slot := f.rx_slot;
        endif;
      endalias;
    else
      next_slot := f.rx_slot;
    endif;
    f.term := f.valid & next_slot != f.rx_slot;
    if f.term & !f.last then
      f.good      := false;
      f.tail_good := false;
    endif;
    if f.last & f.valid & !f.term then
      f.good      := false;
      f.tail_good := false;
      if missed > SPARE then
        f.excused := true;
      endif;
    endif;

  endalias;
end;

-- ----------------------------------------------------------------------------
-- Vote on position 0 as its verdict is made, and delivery
-- ----------------------------------------------------------------------------
procedure vote(i : frame_i; trust : boolean);
var
  same : boolean;
begin
  alias f : frames[i] do
    count_vote(f, f.valid & !f.prime & f.good & trust);

    -- The next frame enters later in this slot, so the voting frame lies
    -- one behind it. The vote reaches every entered frame.
    if PAIR_RULE = 2 & vote_count > 0 then
      if vote_index = INDEX_MOD - 1 then
        vote_count := 0;
        undefine vote_slot;
        undefine vote_index;
      endif;
    endif;

    if f.valid & !f.prime & f.good & trust & f.countdown > 0 then
      same := false;
      if vote_count > 0 then
        same := vote_slot = f.target & vote_index = f.vote_at;
      endif;
      if same & vote_count = 3 then
        if PAIR_RULE = 0 then
          pipe       := ARM_DELAY;
          pipe_slot  := vote_slot;
          pipe_index := vote_index;
        endif;
      else
        if same then
          vote_count := vote_count + 1;
        else
          vote_count := 1;
          vote_slot  := f.target;
          vote_index := f.vote_at;
        endif;
        if vote_count = 3 then
          pipe       := ARM_DELAY;
          pipe_slot  := vote_slot;
          pipe_index := vote_index;
        endif;
      endif;
    endif;
  endalias;
end;

procedure arm_visible();
var
  late : boolean;
begin
  -- The arm is late when its target has entered already. Relative to the
  -- frame entering next, such a target lies past the longest lead.
  late := pipe_index > LEAD_MAX;
  if late & LATE_ARM_RULE = 0 then
    error "arm for a frame that has already entered";
  endif;
  if !(late & LATE_ARM_RULE = 2) then
    if rx_arm & rx_arm_index != pipe_index then
      error "second arm while an arm for another frame is visible";
    endif;
    rx_arm       := true;
    rx_arm_slot  := pipe_slot;
    rx_arm_index := pipe_index;
  endif;
  pipe := 0;
  undefine pipe_slot;
  undefine pipe_index;
end;

procedure deliver(i : frame_i);
begin
  alias f : frames[i] do
    if f.entered & f.valid & !f.prime then
      assert f.seq = 0 "frame delivered out of order or twice";
      assert f.good | f.excused "frame delivered after decoding in a wrong context";
      delivered := true;
    endif;
  endalias;
end;

procedure drop_oldest();
begin
  if !frames[0].entered | age0(0) < AGE_VOTE then
    count_vote(frames[0], false);
  endif;
  advance((frames[0].seq + 1) % SEQ_MOD);
  for i : frame_i do
    if i + 1 < used then
      frames[i] := frames[i+1];
    endif;
  endfor;
  used := used - 1;
  undefine frames[used];
end;

procedure flush();
begin
  while used > 0 do
    drop_oldest();
  endwhile;
  vote_count := 0;
  undefine vote_slot;
  undefine vote_index;
  rx_arm := false;
  undefine rx_arm_slot;
  undefine rx_arm_index;
  if ARM_PIPE_CLEARED then
    pipe := 0;
    undefine pipe_slot;
    undefine pipe_index;
  endif;
  prev_valid := false;
  undefine prev_slot;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------
startstate "running"
begin
  slot_valid[0] := true;
  slot_valid[1] := true;
  valid_seen    := slot_valid;
  load_busy     := false;
  undefine load_slot;

  tx_slot   := 0;
  tx_frames := CHAIN_MIN_M3 - LEAD_MIN;
  arm_req   := false;
  undefine arm_slot;
  undefine arm_lead;
  tx_count  := 0;
  undefine tx_target;
  seq_next  := 0;
  build_frame();

  undefine frames;
  used  := 0;
  phase := POSITIONS - 1;

  rx_lock := false;
  prev_valid := false;
  undefine prev_slot;
  vote_count := 0;
  undefine vote_slot;
  undefine vote_index;
  pipe := 0;
  undefine pipe_slot;
  undefine pipe_index;
  rx_arm := false;
  undefine rx_arm_slot;
  undefine rx_arm_index;
  missed := 0;

  owner_fault := false;
  claim_fault := false;
  delivered   := false;
end;

-- ----------------------------------------------------------------------------
-- Firmware
-- ----------------------------------------------------------------------------
ruleset s : slot_t do

  rule "slot write"
    slot_valid[s]
  ==>
  begin
    if !(tx_in_use(s) | rx_in_use(s) | load_busy) then
      slot_valid[s] := false;
    endif;
  end;

  rule "load"
    !slot_valid[s] & !load_busy
  ==>
  begin
    if !(tx_in_use(s) | rx_in_use(s)) then
      load_busy := true;
      load_slot := s;
    endif;
  end;

  ruleset lead : lead_t do
    rule "arm"
      !arm_req & tx_count = 0 & slot_valid[s] & s != tx_slot
      & tx_frames + lead >= chain_min(tx_slot)
    ==>
    begin
      arm_req  := true;
      arm_slot := s;
      arm_lead := lead;
    end;
  endruleset;

endruleset;

-- ----------------------------------------------------------------------------
-- One slot
-- ----------------------------------------------------------------------------
ruleset hit : boolean do
ruleset trust : boolean do
ruleset lose : boolean do
  rule "slot"
    (lose -> rx_lock)
    & (trust -> rx_lock)
    & (LINE_FAULTS | (hit & (trust | !rx_lock) & !lose))
  ==>
  begin
    delivered := false;

    -- loss of lock clears every tag, the vote and the arm
    if lose then
      rx_lock := false;
      flush();
    endif;

    -- the load finishes within one slot
    if load_busy then
      slot_valid[load_slot] := true;
      load_busy := false;
      undefine load_slot;
    endif;

    -- positions age by one slot
    if used > 0 & phase + POSITIONS * (used - 1) = AGE_LAST then
      deliver(0);
      drop_oldest();
    endif;
    if phase = POSITIONS - 1 then
      phase := 0;
      send_frame(hit);
    else
      phase := phase + 1;
    endif;

    -- lock gained on a frame whose AW hit, as its word 0 reaches entry
    for i : frame_i do
      if i < used then
        if age0(i) = AGE_ENTRY & !rx_lock & frames[i].hit & !lose then
          rx_lock := true;
        endif;
      endif;
    endfor;

    -- events by age
    for i : frame_i do
      if i < used then
        if rx_lock then
          if age0(i) = AGE_ENTRY then enter(i); endif;
          if frames[i].entered then
            if age0(i) = AGE_ENTRY + POSITIONS - memory_of(frames[i].rx_slot) then
              terminate(i);
            endif;
          endif;
          if age0(i) = AGE_VOTE & frames[i].entered then
            vote(i, trust);
          endif;
        endif;
      endif;
    endfor;

    -- frames not entered in lock are lost at once
    for k : frame_i do
      if used > 0 then
        if !frames[0].entered & age0(0) >= AGE_ENTRY then
          drop_oldest();
        endif;
      endif;
    endfor;

    -- arm delay
    if pipe > 0 then
      if pipe = 1 then
        arm_visible();
      else
        pipe := pipe - 1;
      endif;
    endif;

    valid_seen := slot_valid;
  end;
endruleset;
endruleset;
endruleset;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "receiver claims only valid slots"
  !claim_fault;

invariant "slot invalid while a position in the window carries it"
  forall i : frame_i do
    i < used -> (in_window(i) -> slot_valid[frames[i].rx_slot])
  endforall;

cover "announced switch entered from the arm"
  exists i : frame_i do
    i < used & frames[i].entered & frames[i].start & !frames[i].hit & frames[i].good
  endexists;

cover "memory-2 termination entered before a switch"
  exists i : frame_i do
    i < used & frames[i].entered & frames[i].term & frames[i].good & memory_of(frames[i].rx_slot) = 2
  endexists;

cover "memory-3 termination entered before a switch"
  exists i : frame_i do
    i < used & frames[i].entered & frames[i].term & frames[i].good & memory_of(frames[i].rx_slot) = 3
  endexists;

cover "switch armed with one announcement erased"
  rx_arm & missed = SPARE;

liveness "receiver delivers"
  delivered;
