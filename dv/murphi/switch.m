-- ============================================================================
-- switch.m : profile switch messages between firmware, TX, line and RX
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule choices
-- ----------------------------------------------------------------------------
-- Frame counts are scaled down from the design. Lead 8 to 15 becomes 5 to 7,
-- the frame index modulo 16 becomes modulo 8, the minimum chains of 20 and
-- 28 frames become 12 and 14, and the arm lag of four frames becomes two,
-- so countdown 2 stands for countdown 5, the smallest that arms in time.
-- The arm lag stays below the lead, the lead below the index modulus and
-- the index modulus below both minimum chains, as in the design.

const
  LEAD_MIN      : 5;
  LEAD_MAX      : 7;
  INDEX_MOD     : 8;
  CHAIN_MIN_M2  : 12;
  CHAIN_MIN_M3  : 14;
  SEQ_MOD       : 8;

  -- Slot 0 holds a memory-2 profile and slot 1 a memory-3 profile, so every
  -- switch changes the memory. A reload keeps the memory of its slot.
  MEMORY_SLOT0  : 2;
  MEMORY_SLOT1  : 3;

  -- Announcements of one switch that the line may erase while the design
  -- still promises no loss. More erasures excuse the frame before the
  -- target when its termination positions enter as data.
  SPARE         : 1;

  -- 0: an arm for a frame that has already entered is an unexpected message
  -- 1: it stays visible until its index comes round, as the text reads
  -- 2: it is dropped when it forms
  LATE_ARM_RULE : 0;

  -- 0: the old slot leaves TX use at the frame start of the new chain
  -- 1: it leaves TX use when the last word of the old chain is sent
  TX_RELEASE    : 0;

  -- Firmware rewrites a slot that the TX has used only once the receiver has
  -- entered, in lock, a valid frame under the other slot. Off models
  -- firmware that obeys the register rules alone.
  FW_WAITS_RX   : false;

  -- A frame on the line is in flight too, although no in-use rule can see
  -- it. False leaves the line to the data check.
  LINE_OWNED    : true;

  -- A frame whose AW is missed takes the slot of a visible arm. When the
  -- arm is stale or its switch was cancelled, that slot is wrong. True
  -- accepts the frames lost or marked through it.
  WRONG_ARM_EXCUSED : false;

  -- The line may miss an AW, corrupt an overhead and drop lock when true.
  -- False keeps a clean line after the first lock.
  LINE_FAULTS   : true;

  -- A TX reset that cuts a chain while the receiver holds an arm for it may
  -- cost the frame sent last before the reset when this is true.
  RESET_CUT_EXCUSED : false;

  -- 0: every agreeing announcement after the third arms the target again
  -- 1: an armed pair ignores its announcements until another pair replaces
  --    it, or a flush
  -- 2: as 1, and a pair ends when the vote reaches the frame at its target
  --    index, before that frame's own announcement is counted
  PAIR_RULE     : 2;

  -- The vote reaches every frame that leaves the window. False keeps frames
  -- that entered invalid out of it, the earlier reading that shows C9.
  INVALID_REACHED : true;

type
  slot_t   : 0..1;
  index_t  : 0..INDEX_MOD-1;
  lead_t   : LEAD_MIN..LEAD_MAX;
  count_t  : 0..LEAD_MAX;
  memory_t : 2..3;
  chain_t  : 0..CHAIN_MIN_M3 - LEAD_MIN;
  missed_t : 0..SPARE + 1;
  seq_t    : 0..SEQ_MOD-1;
  vote_t   : 0..3;
  lockev_t : enum { STAY, LOSE, GAIN };

  -- frame as the TX sent it
  frame_t : record
    present   : boolean;
    gap       : boolean;
    slot      : slot_t;
    first     : boolean;
    last      : boolean;
    countdown : count_t;
    target    : slot_t;
    seq       : seq_t;
    dirty     : boolean;
  end;

  -- frame as the RX holds it in the window
  entry_t : record
    present   : boolean;
    frame     : frame_t;
    valid     : boolean;
    prime     : boolean;
    slot      : slot_t;
    start     : boolean;
    term      : boolean;
    hit       : boolean;
    target    : index_t;
    good      : boolean;
    tail_good : boolean;
    excused   : boolean;
  end;

var
  -- registers
  slot_valid  : array [slot_t] of boolean;
  load_busy   : boolean;
  load_slot   : slot_t;
  ctrl_slot   : slot_t;
  fw_hold     : array [slot_t] of boolean;

  -- TX path
  tx_reset    : boolean;
  tx_run      : boolean;
  tx_slot     : slot_t;
  tx_frames   : chain_t;
  arm_req     : boolean;
  arm_slot    : slot_t;
  arm_lead    : lead_t;
  tx_count    : count_t;
  tx_target   : slot_t;
  tx_new      : frame_t;
  tx_tail     : frame_t;
  seq_next    : seq_t;

  -- line
  line        : frame_t;

  -- RX path
  rx_lock     : boolean;
  window      : array [0..1] of entry_t;
  vote_count  : vote_t;
  vote_slot   : slot_t;
  vote_index  : index_t;
  rx_arm      : boolean;
  rx_arm_slot : slot_t;
  rx_arm_index: index_t;
  prev_valid  : boolean;
  prev_slot   : slot_t;
  prev_gap    : boolean;
  missed      : missed_t;

  -- checker
  owner_tx    : boolean;
  owner_line  : boolean;
  owner_rx    : boolean;
  delivered   : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
procedure clear_frame(var f : frame_t);
begin
  undefine f;
  f.present := false;
end;

procedure gap_frame(var f : frame_t);
begin
  undefine f;
  f.present := true;
  f.gap     := true;
end;

procedure clear_entry(var e : entry_t);
begin
  undefine e;
  e.present := false;
end;

function memory_of(s : slot_t) : memory_t;
begin
  if s = 0 then return MEMORY_SLOT0; endif;
  return MEMORY_SLOT1;
end;

-- The chain limit is that of the chain being ended.
function chain_min(s : slot_t) : 0..CHAIN_MIN_M3;
begin
  if memory_of(s) = 3 then return CHAIN_MIN_M3; endif;
  return CHAIN_MIN_M2;
end;

function tx_pending() : boolean;
begin
  return arm_req | tx_count > 0;
end;

function tx_in_use(s : slot_t) : boolean;
begin
  if tx_run & tx_slot = s then return true; endif;
  if arm_req & arm_slot = s then return true; endif;
  if tx_count > 0 & tx_target = s then return true; endif;
  if TX_RELEASE = 1 & tx_tail.present then
    if !tx_tail.gap & tx_tail.slot = s then return true; endif;
  endif;
  return false;
end;

function window_uses(s : slot_t) : boolean;
begin
  for i : 0..1 do
    if window[i].present then
      if window[i].valid & window[i].slot = s then return true; endif;
    endif;
  endfor;
  return false;
end;

function rx_in_use(s : slot_t) : boolean;
begin
  return window_uses(s) | (rx_arm & rx_arm_slot = s);
end;

function frame_uses(f : frame_t; s : slot_t) : boolean;
begin
  if !f.present then return false; endif;
  if f.gap then return false; endif;
  return f.slot = s;
end;

procedure mark_dirty(s : slot_t);
begin
  if frame_uses(tx_new, s)  then tx_new.dirty  := true; endif;
  if frame_uses(tx_tail, s) then tx_tail.dirty := true; endif;
  if frame_uses(line, s)    then line.dirty    := true; endif;
end;

function fw_may_write(s : slot_t) : boolean;
begin
  return !FW_WAITS_RX | !fw_hold[s];
end;

-- Sequence numbers are kept relative to the next frame due at the client
-- port, so that states differing only by an offset are one state.
procedure shift_frame(var f : frame_t; k : seq_t);
begin
  if f.present then
    if !f.gap then
      f.seq := (f.seq + SEQ_MOD - k) % SEQ_MOD;
    endif;
  endif;
end;

procedure advance(k : seq_t);
begin
  shift_frame(tx_new, k);
  shift_frame(tx_tail, k);
  shift_frame(line, k);
  for i : 0..1 do
    if window[i].present then
      shift_frame(window[i].frame, k);
    endif;
  endfor;
  seq_next := (seq_next + SEQ_MOD - k) % SEQ_MOD;
end;

-- Frames lost at a legal loss site move the order check past them.
procedure lose(f : frame_t);
begin
  if f.present then
    if !f.gap then
      advance((f.seq + 1) % SEQ_MOD);
    endif;
  endif;
end;

procedure lose_entry(e : entry_t);
begin
  if e.present then
    lose(e.frame);
  endif;
end;

-- Announcements erased since the last frame without one
procedure count_vote(f : frame_t; counted : boolean);
begin
  if !f.present then return; endif;
  if f.gap then
    missed := 0;
  elsif f.countdown = 0 then
    missed := 0;
  elsif !counted & missed <= SPARE then
    missed := missed + 1;
  endif;
end;

-- ----------------------------------------------------------------------------
-- TX frame start
-- ----------------------------------------------------------------------------
procedure tx_frame_start();
var
  count : count_t;
begin
  if tx_reset then
    gap_frame(tx_new);
    return;
  endif;

  -- start or restart under CTRL.TX_SLOT
  if !tx_run then
    if !slot_valid[ctrl_slot] then
      gap_frame(tx_new);
      return;
    endif;
    tx_run    := true;
    tx_slot   := ctrl_slot;
    tx_frames := 0;
    tx_count  := 0;
    undefine tx_target;
  endif;

  -- commit after the frame with countdown 1
  if tx_count = 1 then
    tx_slot   := tx_target;
    tx_frames := 0;
    tx_count  := 0;
    undefine tx_target;
  endif;

  -- countdown or a newly taken arm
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

  undefine tx_new;
  tx_new.present   := true;
  tx_new.gap       := false;
  tx_new.slot      := tx_slot;
  tx_new.first     := tx_frames = 0;
  tx_new.last      := count = 1;
  tx_new.countdown := count;
  if count > 0 then
    tx_new.target := tx_target;
  endif;
  fw_hold[tx_slot] := true;
  tx_new.seq   := seq_next;
  tx_new.dirty := false;
  seq_next := (seq_next + 1) % SEQ_MOD;

  -- The count stops where every lead passes the arm rule.
  if tx_frames < CHAIN_MIN_M3 - LEAD_MIN then
    tx_frames := tx_frames + 1;
  endif;
end;

-- ----------------------------------------------------------------------------
-- RX window exit, vote and delivery
-- ----------------------------------------------------------------------------
procedure take_arm(slot : slot_t; index : index_t; late : boolean);
begin
  if late then
    switch LATE_ARM_RULE
    case 0:
      error "arm for a frame that has already entered";
    case 2:
      return;
    endswitch;
  endif;
  if rx_arm & rx_arm_index != index then
    error "second arm while an arm for another frame is visible";
  endif;
  rx_arm       := true;
  rx_arm_slot  := slot;
  rx_arm_index := index;
end;

procedure rx_exit(trust : boolean);
var
  target : index_t;
  same   : boolean;
begin
  alias e : window[1] do
    if !e.present then return; endif;
    count_vote(e.frame, e.valid & !e.prime & e.good & trust);

    -- The leaving frame lies two behind the frame entering next. The vote
    -- reaches it whatever it holds.
    if PAIR_RULE = 2 & vote_count > 0 & (INVALID_REACHED | e.valid) then
      if vote_index = INDEX_MOD - 2 then
        vote_count := 0;
        undefine vote_slot;
        undefine vote_index;
      endif;
    endif;

    -- vote on a trusted announcement
    if e.valid & !e.prime & !e.frame.gap & e.good & trust then
      if e.frame.countdown > 0 then
        target := e.target;
        same := false;
        if vote_count > 0 then
          same := vote_slot = e.frame.target & vote_index = target;
        endif;
        if same & vote_count = 3 then
          if PAIR_RULE = 0 then
            take_arm(vote_slot, vote_index, e.frame.countdown < 2);
          endif;
        else
          if same then
            vote_count := vote_count + 1;
          else
            vote_count := 1;
            vote_slot  := e.frame.target;
            vote_index := target;
          endif;
          if vote_count = 3 then
            take_arm(vote_slot, vote_index, e.frame.countdown < 2);
          endif;
        endif;
      endif;
    endif;

    -- delivery
    if e.valid & !e.prime & !e.frame.gap then
      assert e.frame.seq = 0 "frame delivered out of order or twice";
      assert e.good | e.excused "frame delivered after decoding in a wrong context";
      delivered := true;
      advance(1);
    else
      lose(e.frame);
    endif;
  endalias;
end;

-- ----------------------------------------------------------------------------
-- RX window entry, rules 1 to 5
-- ----------------------------------------------------------------------------
-- Frame indices are kept relative to the frame entering next.
procedure next_index();
begin
  if vote_count > 0 then
    vote_index := (vote_index + INDEX_MOD - 1) % INDEX_MOD;
  endif;
  if rx_arm then
    rx_arm_index := (rx_arm_index + INDEX_MOD - 1) % INDEX_MOD;
  endif;
  for i : 0..1 do
    if window[i].present then
      if !window[i].frame.gap then
        if window[i].frame.countdown > 0 then
          window[i].target := (window[i].target + INDEX_MOD - 1) % INDEX_MOD;
        endif;
      endif;
    endif;
  endfor;
end;

procedure rx_enter(f : frame_t; hit : boolean);
var
  e         : entry_t;
  armed     : boolean;
  arm_match : boolean;
begin
  undefine e;
  arm_match := false;
  e.present := true;
  e.frame   := f;
  e.hit     := hit;
  if !f.gap then
    if f.countdown > 0 then
      e.target := f.countdown;
    endif;
  endif;
  e.term    := false;

  -- rule 1
  armed := rx_arm & rx_arm_index = 0;
  if hit then
    e.slot := f.slot;
  elsif armed then
    e.slot := rx_arm_slot;
  else
    e.slot := prev_slot;
  endif;
  if armed then
    if !f.gap then
      arm_match := rx_arm_slot = f.slot;
    endif;
    rx_arm := false;
    undefine rx_arm_slot;
    undefine rx_arm_index;
  endif;

  -- rules 2 to 4
  e.valid := slot_valid[e.slot];
  e.prime := !prev_valid;
  e.start := false;
  if e.valid & !e.prime then
    e.start := e.slot != prev_slot;
  endif;

  -- rule 5 on the frame before
  if window[1].present then
    window[1].term := e.slot != window[1].slot;
  endif;

  -- context check against what the TX sent
  if f.gap then
    e.good      := true;
    e.tail_good := true;
    e.excused   := false;
  else
    e.tail_good := e.slot = f.slot & !f.dirty;
    e.good      := e.tail_good;
    if !prev_gap then
      if e.start != f.first then
        e.good := false;
      endif;
      if !e.start & window[1].present then
        if !window[1].tail_good then e.good := false; endif;
      endif;
    endif;
    e.excused := !e.good & !hit & f.first & !arm_match;
    if WRONG_ARM_EXCUSED & armed & !arm_match & !hit then
      e.excused := !e.good;
    endif;
    if window[1].present then
      if window[1].excused then e.excused := !e.good; endif;
    endif;
    if f.dirty & !LINE_OWNED then
      e.excused := true;
    endif;
  endif;

  -- positions 10 and 11 of the frame before as known zeros
  if window[1].present then
    if window[1].term & !window[1].frame.gap then
      if !window[1].frame.last then
        window[1].good      := false;
        window[1].tail_good := false;
        if e.excused | window[1].excused then
          window[1].excused := true;
        elsif RESET_CUT_EXCUSED & e.frame.gap then
          window[1].excused := true;
        endif;
      endif;
    endif;
  endif;

  -- Termination positions of a last frame that enter as data lose its
  -- last-frame CRC and block map, which is excused only when more
  -- announcements were erased than the spare.
  if window[1].present then
    if !window[1].term & window[1].valid & !window[1].frame.gap then
      if window[1].frame.last then
        window[1].good      := false;
        window[1].tail_good := false;
        if missed > SPARE then
          window[1].excused := true;
        endif;
      endif;
    endif;
  endif;

  -- an invalid entry is a loss, allowed only with an excuse
  if !e.valid & !f.gap then
    assert e.excused | e.prime "frame of a valid slot entered invalid";
  endif;

  -- A chain start that follows a frame of the old chain, with at most the
  -- spare of its announcements erased so far, must meet its own arm.
  if !f.gap & f.first & !prev_gap & prev_valid & missed <= SPARE then
    assert arm_match "announced switch entered without its arm";
  endif;

  if e.valid then
    if !tx_run | tx_slot = e.slot then
      fw_hold[1 - e.slot] := false;
    endif;
  endif;

  window[0] := e;
  next_index();
  prev_valid := e.valid;
  prev_slot  := e.slot;
  prev_gap   := f.gap;
end;

procedure rx_flush();
begin
  if window[1].present then count_vote(window[1].frame, false); endif;
  if window[0].present then count_vote(window[0].frame, false); endif;
  lose_entry(window[1]);
  lose_entry(window[0]);
  clear_entry(window[0]);
  clear_entry(window[1]);
  vote_count := 0;
  undefine vote_slot;
  undefine vote_index;
  rx_arm := false;
  undefine rx_arm_slot;
  undefine rx_arm_index;
  prev_valid := false;
  prev_gap   := false;
  undefine prev_slot;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for s : slot_t do
    slot_valid[s] := false;
    fw_hold[s]    := false;
  endfor;
  load_busy := false;
  undefine load_slot;
  ctrl_slot := 0;

  tx_reset  := false;
  tx_run    := false;
  undefine tx_slot;
  tx_frames := 0;
  arm_req   := false;
  undefine arm_slot;
  undefine arm_lead;
  tx_count  := 0;
  undefine tx_target;
  gap_frame(tx_new);
  gap_frame(tx_tail);
  clear_frame(line);
  seq_next  := 0;

  rx_lock := false;
  clear_entry(window[0]);
  clear_entry(window[1]);
  vote_count := 0;
  undefine vote_slot;
  undefine vote_index;
  rx_arm := false;
  undefine rx_arm_slot;
  undefine rx_arm_index;
  prev_valid := false;
  undefine prev_slot;
  prev_gap := false;
  missed   := 0;

  owner_tx    := false;
  owner_line  := false;
  owner_rx    := false;
  delivered   := false;
end;

-- ----------------------------------------------------------------------------
-- Firmware register calls
-- ----------------------------------------------------------------------------
ruleset s : slot_t do

  rule "slot write"
    fw_may_write(s)
  ==>
  begin
    if !(tx_in_use(s) | rx_in_use(s) | load_busy) then
      if frame_uses(tx_new, s) | frame_uses(tx_tail, s) then owner_tx := true; endif;
      if frame_uses(line, s) then owner_line := true; endif;
      if window_uses(s) then owner_rx := true; endif;
      mark_dirty(s);
      slot_valid[s] := false;
    endif;
  end;

  rule "load"
    fw_may_write(s) & !slot_valid[s]
  ==>
  begin
    if !(tx_in_use(s) | rx_in_use(s) | load_busy) then
      load_busy := true;
      load_slot := s;
    endif;
  end;

  rule "set TX_SLOT"
    ctrl_slot != s
  ==>
  begin
    ctrl_slot := s;
  end;

  ruleset lead : lead_t do
    rule "arm"
      true
    ==>
    begin
      if tx_run then
        if slot_valid[s] & s != tx_slot & !tx_pending()
           & tx_frames + lead >= chain_min(tx_slot) then
          arm_req  := true;
          arm_slot := s;
          arm_lead := lead;
        endif;
      endif;
    end;
  endruleset;

endruleset;

rule "load done"
  load_busy
==>
begin
  slot_valid[load_slot] := true;
  load_busy := false;
  undefine load_slot;
end;

rule "TX reset"
  !tx_reset
==>
begin
  tx_reset := true;
  tx_run   := false;
  undefine tx_slot;
  tx_frames := 0;
  arm_req  := false;
  undefine arm_slot;
  undefine arm_lead;
  tx_count := 0;
  undefine tx_target;
  if tx_tail.present & !tx_tail.gap then
    seq_next := tx_tail.seq;
  elsif tx_new.present & !tx_new.gap then
    seq_next := tx_new.seq;
  endif;
  if tx_tail.present then
    gap_frame(tx_tail);
  endif;
  gap_frame(tx_new);
end;

rule "TX reset release"
  tx_reset
==>
begin
  tx_reset := false;
end;

-- ----------------------------------------------------------------------------
-- TX tail and frame time
-- ----------------------------------------------------------------------------
rule "TX tail sent"
  tx_tail.present & !line.present
==>
begin
  line := tx_tail;
  clear_frame(tx_tail);
end;

ruleset hit : boolean do
ruleset trust : boolean do
ruleset event : lockev_t do
  rule "frame time"
    line.present & !tx_tail.present
    & (event = STAY | (event = LOSE & rx_lock) | (event = GAIN & !rx_lock & hit & !line.gap))
    & (hit -> !line.gap)
    & (trust -> rx_lock)
    & (LINE_FAULTS | ((hit | line.gap) & (trust | !rx_lock) & event != LOSE))
  ==>
  begin
    delivered := false;
    if event = LOSE then
      rx_lock := false;
      rx_flush();
    endif;

    if rx_lock then
      rx_exit(trust);
      window[1] := window[0];
      clear_entry(window[0]);
      rx_enter(line, hit);
    elsif event = GAIN then
      rx_lock  := true;
      rx_enter(line, hit);
    else
      count_vote(line, false);
      lose(line);
    endif;
    clear_frame(line);

    tx_tail := tx_new;
    tx_frame_start();
  end;
endruleset;
endruleset;
endruleset;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "slot rewritten under a frame in the TX path"
  !owner_tx;

invariant "slot rewritten under a frame on the line"
  !(owner_line & LINE_OWNED);

invariant "slot rewritten under a frame in the window"
  !owner_rx;

invariant "receiver claims only valid slots"
  forall i : 0..1 do
    window[i].present -> (window[i].valid -> slot_valid[window[i].slot])
  endforall;

cover "announced switch entered"
  window[0].present & window[0].start & window[0].good & !window[0].hit;

cover "memory-2 termination entered before a switch"
  window[1].present & window[1].term & window[1].good & memory_of(window[1].slot) = 2;

cover "memory-3 termination entered before a switch"
  window[1].present & window[1].term & window[1].good & memory_of(window[1].slot) = 3;

cover "arm visible to entry"
  rx_arm;

function arm_possible() : boolean;
begin
  if !tx_run then return false; endif;
  if tx_pending() then return false; endif;
  if tx_frames + LEAD_MAX < chain_min(tx_slot) then return false; endif;
  return exists s : slot_t do slot_valid[s] & s != tx_slot endexists;
end;

liveness "firmware can arm again"
  arm_possible();

liveness "receiver delivers"
  delivered;
