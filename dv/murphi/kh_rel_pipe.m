-- kh_rel read-modify-write pipeline, tracking table and lazy timer wheel, one rule per clock cycle.

-- CONFIGURATION
const
  ENTRIES  : 2;
  PACKETS  : 2;          -- packets per message
  MESSAGES : 2;          -- messages through the one message slot, one after another
  RETRY    : 2;
  SLOTS    : 4;          -- timer wheel slots, one per time step
  DMOD     : 8;          -- deadline counter, more than twice the longest timeout
  TIMEOUT  : 2;
  BACKOFF  : 1;
  TMIN     : 1;          -- shortest programmed timeout or backoff

  -- rules under check; each one set false gives a model that must fail
  RULE_MSG_FWD    : true;  -- an event takes the message record written by the events ahead
  RULE_LINK_MIN   : true;  -- link no further ahead than TMIN
  RULE_DROP_FIRST : true;  -- a free pop drop clears the linked bit before allocation reads it

  GMAX : PACKETS * MESSAGES;

-- TYPES
type
  EntryId : 0..ENTRIES - 1;
  Link    : 0..ENTRIES;    -- ENTRIES is the empty pointer
  SlotId  : 0..SLOTS - 1;
  Time    : 0..DMOD - 1;
  Gen     : 0..GMAX;
  MsgGen  : 0..MESSAGES;
  Count   : 0..PACKETS;
  Attempt : 1..RETRY;

  EvKind  : enum {EV_ACK, EV_NACK, EV_PROT, EV_POP, EV_FINAL};
  Fail   : enum {ERR_NONE, ERR_TIMEOUT, ERR_PROT};

  EntryRam : record
    gen  : Gen;
    mgen : MsgGen;
    att  : Attempt;
    dl   : Time;
  end;

  MsgRec : record
    active   : boolean;
    gen      : MsgGen;
    finished : Count;
    final    : Count;
    final_ok : boolean;
    err      : Fail;
  end;

  -- one pipeline stage: the event, and what its read stage saw
  Stage : record
    valid : boolean;
    kind  : EvKind;
    entry : EntryId;
    gen   : Gen;             -- tag generation of an answer
    count : Count;           -- final count
    ent   : EntryRam;
    busy  : boolean;
    msg   : MsgRec;
  end;

-- STATE
var
  ram      : array [EntryId] of EntryRam;
  free     : array [EntryId] of boolean;     -- flops
  linked   : array [EntryId] of boolean;     -- flops
  gen_next : array [EntryId] of Gen;         -- kept with the free list
  next     : array [EntryId] of Link;        -- next-pointer RAM
  head     : array [SlotId] of Link;
  tail     : array [SlotId] of Link;
  now      : Time;

  msg      : MsgRec;
  s1       : Stage;                          -- read
  s2       : Stage;                          -- modify
  s3       : Stage;                          -- write
  answer   : Stage;                          -- answer waiting to issue

  -- kh_tx side
  tx_msgs     : 0..MESSAGES;
  tx_launched : Count;
  tx_stop     : boolean;
  tx_final    : boolean;                     -- final count sent

  -- fabric
  copies   : array [EntryId] of 0..RETRY;    -- copies of the current tag not yet answered
  stale    : array [EntryId] of boolean;     -- an answer of an older tag may arrive
  stale_gen: array [EntryId] of Gen;

  -- ghosts
  g_finished : Count;
  g_done     : 0..MESSAGES;

-- HELPERS
function slot_of(t : Time) : SlotId;
begin
  return t % SLOTS;
end;

function tadd(t : Time; d : 0..DMOD) : Time;
begin
  return (t + d) % DMOD;
end;

-- deadline reached at or before time now
function expired(dl : Time) : boolean;
begin
  return (now + DMOD - dl) % DMOD < DMOD / 2;
end;

procedure clear_stage(var s : Stage);
begin
  undefine s;
  s.valid := false;
end;

procedure link(e : EntryId; dl : Time);
var t : Time;
var s : SlotId;
begin
  t := dl;
  if RULE_LINK_MIN & (dl + DMOD - now) % DMOD > TMIN then
    t := tadd(now, TMIN);
  endif;
  if t = now then
    t := tadd(now, 1);
  endif;
  s := slot_of(t);
  next[e] := ENTRIES;
  if head[s] = ENTRIES then
    head[s] := e;
  else
    next[tail[s]] := e;
  endif;
  tail[s] := e;
  linked[e] := true;
end;

function in_pipe(e : EntryId) : boolean;
begin
  return (s1.valid & s1.kind != EV_FINAL & s1.entry = e)
       | (s2.valid & s2.kind != EV_FINAL & s2.entry = e)
       | (s3.valid & s3.kind != EV_FINAL & s3.entry = e);
end;

function list_count(e : EntryId) : 0..ENTRIES * SLOTS;
var n : 0..ENTRIES * SLOTS;
var p : Link;
var steps : 0..ENTRIES + 1;
begin
  n := 0;
  for s : SlotId do
    p := head[s];
    steps := 0;
    while p != ENTRIES & steps <= ENTRIES do
      if p = e then
        n := n + 1;
      endif;
      p := next[p];
      steps := steps + 1;
    endwhile;
  endfor;
  return n;
end;

function pop_in_pipe() : boolean;
begin
  return (s1.valid & s1.kind = EV_POP) | (s2.valid & s2.kind = EV_POP)
       | (s3.valid & s3.kind = EV_POP);
end;

-- only the entry is a hazard key, the message record is forwarded
function hazard(kind : EvKind; e : EntryId) : boolean;
begin
  return kind != EV_FINAL
     & ((s2.valid & s2.kind != EV_FINAL & s2.entry = e)
        | (s3.valid & s3.kind != EV_FINAL & s3.entry = e));
end;

-- WRITE STAGE
procedure entry_done(e : EntryId; err : Fail);
begin
  free[e] := true;
  if copies[e] > 0 then
    stale[e] := true;
    stale_gen[e] := ram[e].gen;
  endif;
  copies[e] := 0;
  g_finished := g_finished + 1;
  s3.msg.finished := s3.msg.finished + 1;
  if err != ERR_NONE & s3.msg.err = ERR_NONE then
    s3.msg.err := err;
    tx_stop := true;
  endif;
end;

procedure commit();
var e : EntryId;
var live : boolean;
begin
  e := s3.entry;
  live := s3.kind != EV_FINAL & s3.busy & s3.ent.gen = s3.gen;
  switch s3.kind
    case EV_ACK:
      if live then
        entry_done(e, ERR_NONE);
      endif;
    case EV_PROT:
      if live then
        entry_done(e, ERR_PROT);
      endif;
    case EV_NACK:
      if live then
        if s3.msg.err != ERR_NONE | s3.ent.att = RETRY then
          entry_done(e, ERR_TIMEOUT);
        else
          ram[e].dl := tadd(now, BACKOFF);
        endif;
      endif;
    case EV_POP:
      if !s3.busy then
        linked[e] := false;
      elsif s3.msg.err != ERR_NONE then
        linked[e] := false;
        entry_done(e, ERR_NONE);
      elsif !expired(s3.ent.dl) then
        link(e, s3.ent.dl);
      else
        if (now + DMOD - s3.ent.dl) % DMOD > 0 then
          error "timer popped an entry after its deadline";
        endif;
        if s3.ent.att = RETRY then
          linked[e] := false;
          entry_done(e, ERR_TIMEOUT);
        else
          ram[e].att := s3.ent.att + 1;
          ram[e].dl := tadd(now, TIMEOUT);
          copies[e] := copies[e] + 1;
          link(e, ram[e].dl);
        endif;
      endif;
    case EV_FINAL:
      s3.msg.final := s3.count;
      s3.msg.final_ok := true;
  endswitch;

  -- lost update check, then one completion per message
  if !s3.msg.active then
    return;
  endif;
  if s3.msg.finished != g_finished then
    error "message counter update lost";
  endif;
  msg := s3.msg;
  if msg.final_ok & msg.finished = msg.final then
    if exists x : EntryId do !free[x] & ram[x].mgen = msg.gen endexists then
      error "message completed with a packet in flight";
    endif;
    g_done := g_done + 1;
    msg.active := false;
    undefine msg.finished;
    undefine msg.final;
    undefine msg.final_ok;
    undefine msg.err;
  endif;
end;

-- READ STAGE
procedure issue(kind : EvKind; e : EntryId; gen : Gen; count : Count);
begin
  s1.valid := true;
  s1.kind := kind;
  s1.entry := e;
  s1.gen := gen;
  s1.count := count;
  s1.ent := ram[e];
  s1.busy := !free[e];
  s1.msg := msg;
end;

-- CLOCK
-- answer: 0 none, 1 ACK, 2 NACK, 3 NACK PROT, 4 stale ACK, 5 copy lost
-- boost: 0 none, 1 a waiting pop, 2 the final count goes ahead of the waiting answer
ruleset a : 0..5; ae : EntryId; alloc : boolean; ax : EntryId; boost : 0..2 do
  rule "cycle"
    (a = 0 | !answer.valid)
    & (boost = 0 | answer.valid)
    & (a != 1 & a != 2 & a != 3 & a != 5 | copies[ae] > 0)
    & (a != 4 | stale[ae])
    & (!alloc | (free[ax] & msg.active & !tx_stop & tx_launched < PACKETS))
    & (a = 0 | ae = 0)
    & (alloc | ax = 0)
  ==>
  var issued : boolean;
  var e : EntryId;
  var dl : Time;
  var linked_before : boolean;
  var stop_before : boolean;
  var incoming : Stage;
  var first : Link;
  begin
    linked_before := linked[ax];
    stop_before := tx_stop;

    -- answer from the fabric, taken from the start-of-cycle state
    clear_stage(incoming);
    switch a
      case 1:
        incoming.valid := true;
        incoming.kind := EV_ACK;
        incoming.entry := ae;
        incoming.gen := ram[ae].gen;
        copies[ae] := copies[ae] - 1;
      case 2:
        incoming.valid := true;
        incoming.kind := EV_NACK;
        incoming.entry := ae;
        incoming.gen := ram[ae].gen;
        copies[ae] := copies[ae] - 1;
      case 3:
        incoming.valid := true;
        incoming.kind := EV_PROT;
        incoming.entry := ae;
        incoming.gen := ram[ae].gen;
        copies[ae] := copies[ae] - 1;
      case 4:
        incoming.valid := true;
        incoming.kind := EV_ACK;
        incoming.entry := ae;
        incoming.gen := stale_gen[ae];
        stale[ae] := false;
      case 5:
        copies[ae] := copies[ae] - 1;
    endswitch;

    -- write stage
    if s3.valid then
      commit();
    endif;

    -- advance, forwarding the message record from the write stage
    s3 := s2;
    if RULE_MSG_FWD & s3.valid then
      s3.msg := msg;
    endif;
    s2 := s1;
    clear_stage(s1);

    -- issue one event, answers first unless a starved source is boosted ahead of them
    issued := false;
    first := head[slot_of(now)];
    if boost = 1 & first != ENTRIES & !free[first] & !hazard(EV_POP, first) then
      head[slot_of(now)] := next[first];
      undefine next[first];
      if head[slot_of(now)] = ENTRIES then
        undefine tail[slot_of(now)];
      endif;
      issue(EV_POP, first, 0, 0);
      issued := true;
    elsif boost = 2 & msg.active & (tx_launched = PACKETS | stop_before) & !tx_final
        & !hazard(EV_FINAL, 0) then
      issue(EV_FINAL, 0, 0, tx_launched);
      tx_final := true;
      issued := true;
    elsif answer.valid then
      if !hazard(answer.kind, answer.entry) then
        issue(answer.kind, answer.entry, answer.gen, 0);
        clear_stage(answer);
      endif;
      issued := true;
    elsif msg.active & (tx_launched = PACKETS | stop_before) & !tx_final then
      if !hazard(EV_FINAL, 0) then
        issue(EV_FINAL, 0, 0, tx_launched);
        tx_final := true;
      endif;
      issued := true;
    elsif head[slot_of(now)] != ENTRIES then
      e := head[slot_of(now)];
      if free[e] then
        -- free entries are dropped without a tracking RAM access
        head[slot_of(now)] := next[e];
        undefine next[e];
        if head[slot_of(now)] = ENTRIES then
          undefine tail[slot_of(now)];
        endif;
        linked[e] := false;
      elsif !hazard(EV_POP, e) then
        head[slot_of(now)] := next[e];
        undefine next[e];
        if head[slot_of(now)] = ENTRIES then
          undefine tail[slot_of(now)];
        endif;
        issue(EV_POP, e, 0, 0);
        issued := true;
      endif;
    elsif !pop_in_pipe() then
      now := tadd(now, 1);
    endif;

    -- allocation is a blind write
    if alloc then
      dl := tadd(now, TIMEOUT);
      ram[ax].gen := gen_next[ax];
      ram[ax].mgen := msg.gen;
      ram[ax].att := 1;
      ram[ax].dl := dl;
      gen_next[ax] := gen_next[ax] + 1;
      free[ax] := false;
      copies[ax] := 1;
      -- the drop above must be seen here, or the entry is never linked
      if !(RULE_DROP_FIRST ? linked[ax] : linked_before) then
        link(ax, dl);
      endif;
      tx_launched := tx_launched + 1;
    endif;

    if incoming.valid then
      answer := incoming;
    endif;
  end;
endruleset;

rule "message starts"
  !msg.active & tx_msgs < MESSAGES
  & !s1.valid & !s2.valid & !s3.valid
==>
begin
  tx_msgs := tx_msgs + 1;
  msg.active := true;
  msg.gen := tx_msgs;
  msg.finished := 0;
  msg.final_ok := false;
  undefine msg.final;
  msg.err := ERR_NONE;
  tx_launched := 0;
  tx_stop := false;
  tx_final := false;
  g_finished := 0;
end;

-- START
startstate
begin
  for e : EntryId do
    undefine ram[e];
    free[e] := true;
    linked[e] := false;
    gen_next[e] := 0;
    undefine next[e];
    copies[e] := 0;
    stale[e] := false;
    undefine stale_gen[e];
  endfor;
  for s : SlotId do
    head[s] := ENTRIES;
    undefine tail[s];
  endfor;
  now := 0;
  undefine msg;
  msg.active := false;
  msg.gen := 0;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  clear_stage(answer);
  tx_msgs := 0;
  tx_launched := 0;
  tx_stop := false;
  tx_final := false;
  g_finished := 0;
  g_done := 0;
end;

-- PROPERTIES
invariant "entry in two lists"
  forall e : EntryId do list_count(e) <= 1 endforall;

invariant "busy entry off the timer wheel"
  forall e : EntryId do
    free[e] | list_count(e) = 1 | (in_pipe(e) & linked[e])
  endforall;

invariant "linked bit disagrees with the lists"
  forall e : EntryId do
    !linked[e] | list_count(e) = 1 | in_pipe(e)
  endforall;

invariant "more completions than messages"
  g_done <= tx_msgs;

liveness "every message completes and every entry is freed"
  tx_msgs = MESSAGES & !msg.active & forall e : EntryId do free[e] endforall;
