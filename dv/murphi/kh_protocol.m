-- Reliability protocol of one sender and one receiver over a lossy fabric.

-- CONFIGURATION
const
  NUM_MBX      : 1;      -- mailbox messages, posted in any order
  NUM_WRITE    : 0;      -- RDMA writes to one address, each posted after the last completes
  NUM_READ     : 0;      -- served reads, READ_RESP from the owner to the initiator
  NUM_FOREIGN  : 1;      -- messages of other senders that land in the same dedup set
  FOREIGN_RING : true;   -- and in the same mailbox ring
  ENTRIES      : 2;
  RETRY        : 2;      -- attempts per packet
  WAYS         : 2;
  PENDING      : 3;
  RING         : 1;
  HOLD         : 2;      -- receiver packet buffer
  CHANNEL      : 2;      -- packets in flight each way
  MAX_TX_RESET : 1;
  MAX_RX_RESET : 1;
  FABRIC_DUP   : false;  -- a fabric that copies packets, which the drain rule does not allow

  -- time bounds in ticks
  W : 1;                 -- one-way fabric latency
  H : 1;                 -- receive hold, head arrival to accept decision
  M : 1;                 -- accept to memory write visible
  L : 4;                 -- dedup lifetime

  -- rules under check; each one set false gives a model that must fail
  RULE_DRAIN          : true;  -- completion waits W + H + M after the last unanswered copy left
  RULE_OLDER_DRAIN    : true;  -- an answered newest copy still waits for older unanswered ones
  RULE_REPORT_FIRST   : true;  -- a resend is the newest copy only once its departure is reported
  RULE_HOLD_DROP      : true;  -- receiver drops a packet held longer than H
  RULE_RESEND_HOLD    : true;  -- an ACK during a resend waits for departure or cancel
  RULE_PENDING_WAY    : true;  -- pending messages occupy a way in the full-set check
  RULE_PENDING_KEEP   : true;  -- delivered pending entry stays until older lookups decide
  RULE_TWO_INC        : true;  -- READ_RESP carries the initiator incarnation as well
  RULE_STOP_AT_DEPART : true;  -- mailbox retry stop checked as the copy leaves
  RULE_SWEEP_MARGIN   : true;  -- sweep clears only entries older than L + H
  RULE_INC_ECHO       : true;  -- answers echo the requester incarnation
  RULE_RX_QUIET       : true;  -- receiver drops mailbox packets for L after reset
  RULE_TX_QUIET       : true;  -- sender launches nothing for W + H + M after reset
  RULE_NACK_UNKNOWN   : true;  -- TIMEOUT instead of the NACK code once a replaced copy was unanswered
  RULE_OLDER_STICKY   : true;  -- that unanswered copy is remembered after its drain time has run out
  RULE_SEEN_ANSWER    : true;  -- and is judged by its answer, not by the age of its departure
  RULE_WAY_MARGIN     : true;  -- a dedup way is free only once older than L + H
  RULE_CLOSE_DRAINED  : true;  -- a read chunk closes only with no write into it in flight

  NUM_OPS   : NUM_MBX + NUM_WRITE + NUM_READ;
  STOP      : L - W - H;
  DRAIN     : W + H + M + 1;
  ANSWERED  : DRAIN + 1;
  DEDUP_MAX : L + H + 1;

-- TYPES
type
  OpId     : 0..NUM_OPS - 1;
  EntryId  : 0..ENTRIES - 1;
  Gen      : 0..NUM_OPS;
  Attempt  : 1..RETRY;
  Sent     : 0..RETRY;
  TxInc    : 0..MAX_TX_RESET;
  RxInc    : 0..MAX_RX_RESET;
  FwdSlot  : scalarset(CHANNEL);
  BwdSlot  : scalarset(CHANNEL);
  HoldSlot : scalarset(HOLD);
  Way      : 0..WAYS - 1;
  PendId   : 0..PENDING - 1;

  OpKind   : enum {K_MBX, K_WRITE, K_READ};
  OpState  : enum {O_IDLE, O_ACTIVE, O_DONE, O_ABORT};
  Status   : enum {S_OK, S_TIMEOUT, S_PROT, S_FAULT, S_FULL, S_BUSY, S_STALE};
  EntState : enum {E_FREE, E_SEND, E_WAIT, E_BACKOFF, E_DRAIN};
  PktKind  : enum {P_DATA, P_ACK, P_NACK};

  Op : record
    state  : OpState;
    status : Status;
    enq    : 0..2;       -- mailbox enqueues seen by software
    written: boolean;
    rinc   : RxInc;      -- READ_RESP only, from the read request
    rgen   : Gen;
  end;

  Entry : record
    state     : EntState;
    op        : OpId;
    gen       : Gen;
    att       : Attempt;  -- latest attempt assigned
    sent      : Sent;     -- copies whose departure is recorded
    first_age : 0..STOP + 1;
    last_age  : 0..ANSWERED; -- newest recorded copy, saturates at DRAIN
    old_age   : 0..DRAIN; -- newest of the older copies that were unanswered when replaced
    reporting : boolean;  -- a resend has left and its departure report is not taken yet
    report_age: 0..DRAIN;
    older_seen: boolean;  -- some copy was unanswered when the next departure was recorded
    held_nack : boolean;  -- NACK of the reporting resend, applied with its report
    held_code : Status;
    early     : boolean;  -- answered before its report, broken variant only
    acked     : boolean;
    result    : Status;
  end;

  -- copy being prepared inside the sender, not yet departed
  Prep : record
    valid : boolean;
    op    : OpId;
    gen   : Gen;
    att   : Attempt;
  end;

  Pkt : record
    valid : boolean;
    kind  : PktKind;
    op    : OpId;         -- ghost
    idx   : EntryId;
    gen   : Gen;
    att   : Attempt;
    inc   : TxInc;        -- sender incarnation, echoed by answers
    rinc  : RxInc;        -- initiator incarnation of a READ_RESP
    rgen  : Gen;          -- read chunk generation of a READ_RESP
    code  : Status;
    age   : 0..W;
  end;

  Held : record
    valid   : boolean;
    pkt     : Pkt;
    age     : 0..H + 1;   -- since head arrival
    looked  : boolean;    -- dedup RAM read done
    ram_hit : boolean;
    ram_occ : 0..WAYS;
    writing : boolean;    -- WRITE or READ_RESP accepted, memory write in flight
    wage    : 0..M;
  end;

  DedupWay : record
    valid   : boolean;
    foreign : boolean;
    inc     : TxInc;
    idx     : EntryId;
    gen     : Gen;
    age     : 0..DEDUP_MAX;
  end;

  PendEntry : record
    valid     : boolean;
    foreign   : boolean;
    op        : OpId;     -- ghost
    inc       : TxInc;
    idx       : EntryId;
    gen       : Gen;
    att       : Attempt;
    delivered : boolean;
    age       : 0..M;
    keep      : array [HoldSlot] of boolean;
  end;

-- STATE
var
  ops        : array [OpId] of Op;
  entries    : array [EntryId] of Entry;
  preps      : array [EntryId] of Prep;
  gen_next   : array [EntryId] of Gen;
  tx_inc     : TxInc;
  tx_resets  : 0..MAX_TX_RESET;
  tx_quiet   : 0..DRAIN;

  fwd        : array [FwdSlot] of Pkt;
  bwd        : array [BwdSlot] of Pkt;

  rx_inc     : RxInc;
  rx_resets  : 0..MAX_RX_RESET;
  rx_quiet   : 0..L;
  held       : array [HoldSlot] of Held;
  ways       : array [Way] of DedupWay;
  pend       : array [PendId] of PendEntry;
  ring_used  : 0..RING;
  ring_full  : 0..RING;   -- published, not yet consumed
  foreign    : 0..NUM_FOREIGN;
  mem        : 0..NUM_WRITE;
  last_ok    : 0..NUM_WRITE;
  rd_open    : boolean;
  rd_full    : boolean;
  rd_op      : OpId;      -- ghost
  rd_gen     : Gen;
  rd_next    : Gen;

-- HELPERS
function kind(o : OpId) : OpKind;
begin
  if o < NUM_MBX then return K_MBX; endif;
  if o < NUM_MBX + NUM_WRITE then return K_WRITE; endif;
  return K_READ;
end;

function write_value(o : OpId) : 0..NUM_WRITE;
begin
  return o - NUM_MBX + 1;
end;

function fwd_free() : boolean;
begin
  return exists s : FwdSlot do !fwd[s].valid endexists;
end;

procedure clear_pkt(var p : Pkt);
begin
  undefine p;
  p.valid := false;
end;

procedure send_fwd(p : Pkt);
var done : boolean;
begin
  done := false;
  for s : FwdSlot do
    if !done & !fwd[s].valid then
      fwd[s] := p;
      done := true;
    endif;
  endfor;
  assert done "forward channel overflow";
end;

-- an answer into a full channel is lost, which the fabric may do anyway
procedure send_bwd(kind_in : PktKind; p : Pkt; code_in : Status);
var done : boolean;
begin
  done := false;
  for s : BwdSlot do
    if !done & !bwd[s].valid then
      bwd[s] := p;
      bwd[s].valid := true;
      bwd[s].kind := kind_in;
      undefine bwd[s].age;
      undefine bwd[s].rinc;
      undefine bwd[s].rgen;
      if kind_in = P_NACK then
        bwd[s].code := code_in;
      else
        undefine bwd[s].code;
      endif;
      if !RULE_INC_ECHO then
        undefine bwd[s].inc;
      endif;
      done := true;
    endif;
  endfor;
end;

procedure clear_entry(e : EntryId);
begin
  undefine entries[e];
  entries[e].state := E_FREE;
end;

procedure clear_prep(e : EntryId);
begin
  undefine preps[e];
  preps[e].valid := false;
end;

procedure clear_held(h : HoldSlot);
begin
  undefine held[h];
  held[h].valid := false;
  for p : PendId do
    if pend[p].valid & pend[p].delivered then
      pend[p].keep[h] := false;
    endif;
  endfor;
end;

procedure clear_pend(p : PendId);
begin
  undefine pend[p];
  pend[p].valid := false;
end;

procedure clear_way(w : Way);
begin
  undefine ways[w];
  ways[w].valid := false;
end;

-- SENDER
procedure complete(o : OpId; s : Status);
begin
  if ops[o].state = O_DONE then
    error "operation completed twice";
  endif;
  if ops[o].state = O_ACTIVE then
    ops[o].state := O_DONE;
    ops[o].status := s;
    if s = S_OK then
      switch kind(o)
        case K_MBX:
          assert ops[o].enq = 1 "OK before the message is visible";
        case K_WRITE:
          assert ops[o].written & mem = write_value(o) "OK before the data is visible";
          last_ok := write_value(o);
        case K_READ:
          -- a READ_RESP for a read that a receiver reset closed is NACKed STALE
          assert ops[o].written | ops[o].rinc != rx_inc "OK before the read data is placed";
      endswitch;
    endif;
    if kind(o) = K_MBX & s != S_OK & s != S_TIMEOUT then
      assert ops[o].enq = 0 "NACK status for a message that was enqueued";
    endif;
  endif;
end;

function drained(e : EntryId) : boolean;
begin
  return entries[e].last_age >= DRAIN & entries[e].old_age = DRAIN & !entries[e].reporting;
end;

procedure finish(e : EntryId; s_in : Status);
var s : Status;
begin
  -- an earlier copy of a resent message may still be enqueued
  s := s_in;
  if RULE_NACK_UNKNOWN & kind(entries[e].op) = K_MBX & s != S_OK
     & ((RULE_OLDER_STICKY ? entries[e].older_seen : entries[e].old_age < DRAIN) | FABRIC_DUP) then
    s := S_TIMEOUT;
  endif;
  entries[e].state := E_DRAIN;
  entries[e].result := s;
  if !RULE_DRAIN | drained(e) then
    complete(entries[e].op, s);
    clear_entry(e);
  endif;
end;

-- NACK STALE finishes the packet with OK, since there is no STALE status
procedure take_nack(e : EntryId; code : Status);
begin
  if code = S_PROT then
    finish(e, code);
  elsif code = S_STALE then
    finish(e, S_OK);
  elsif entries[e].sent = RETRY then
    finish(e, code);
  else
    entries[e].state := E_BACKOFF;
  endif;
end;

procedure request_resend(e : EntryId);
begin
  assert !preps[e].valid "second resend prepared";
  entries[e].state := E_SEND;
  entries[e].att := entries[e].att + 1;
  entries[e].acked := false;
  preps[e].valid := true;
  preps[e].op := entries[e].op;
  preps[e].gen := entries[e].gen;
  preps[e].att := entries[e].att;
end;

ruleset o : OpId do
  rule "post"
    ops[o].state = O_IDLE
    & (kind(o) != K_WRITE | o = NUM_MBX | ops[o - 1].state = O_DONE | ops[o - 1].state = O_ABORT)
    & (kind(o) != K_READ | (!rd_open & (o = NUM_MBX + NUM_WRITE | ops[o - 1].state != O_IDLE)))
    & exists e : EntryId do entries[e].state = E_FREE & !preps[e].valid endexists
  ==>
  var e : EntryId;
  begin
    e := 0;
    while entries[e].state != E_FREE | preps[e].valid do
      e := e + 1;
    endwhile;
    ops[o].state := O_ACTIVE;
    entries[e].state := E_SEND;
    entries[e].op := o;
    entries[e].gen := gen_next[e];
    entries[e].att := 1;
    entries[e].sent := 0;
    entries[e].reporting := false;
    entries[e].older_seen := false;
    entries[e].held_nack := false;
    entries[e].acked := false;
    gen_next[e] := gen_next[e] + 1;
    preps[e].valid := true;
    preps[e].op := o;
    preps[e].gen := entries[e].gen;
    preps[e].att := 1;

    -- the initiator opens its read chunk when it sends READ_REQ
    if kind(o) = K_READ then
      rd_open := true;
      rd_op := o;
      rd_gen := rd_next;
      rd_next := rd_next + 1;
      ops[o].rinc := rx_inc;
      ops[o].rgen := rd_gen;
    endif;
  end;
endruleset;

ruleset e : EntryId do
  rule "depart"
    preps[e].valid & fwd_free() & tx_quiet = DRAIN
  ==>
  var p : Pkt;
  begin
    if ops[preps[e].op].state = O_DONE then
      error "resend read the source after completion";
    endif;

    -- orphan copy of an entry that finished early
    if !(entries[e].state = E_SEND & entries[e].gen = preps[e].gen) then
      clear_prep(e);
    elsif kind(entries[e].op) = K_MBX & entries[e].sent > 0
          & entries[e].first_age > STOP & RULE_STOP_AT_DEPART then
      clear_prep(e);
      if entries[e].acked then
        finish(e, S_OK);
      else
        finish(e, S_TIMEOUT);
      endif;
    else
      undefine p;
      p.valid := true;
      p.kind := P_DATA;
      p.op := preps[e].op;
      p.idx := e;
      p.gen := preps[e].gen;
      p.att := preps[e].att;
      p.inc := tx_inc;
      p.age := 0;
      if kind(p.op) = K_READ then
        p.rinc := ops[p.op].rinc;
        p.rgen := ops[p.op].rgen;
      endif;
      send_fwd(p);
      clear_prep(e);

      -- a first copy is recorded as it leaves, a resend through its departure report
      if entries[e].sent = 0 then
        entries[e].first_age := 0;
        entries[e].sent := 1;
        entries[e].last_age := 0;
        entries[e].old_age := DRAIN;
        entries[e].state := E_WAIT;
      else
        entries[e].reporting := true;
        entries[e].report_age := 0;
        entries[e].early := false;
      endif;
    endif;
  end;

  rule "departure report"
    entries[e].state != E_FREE & entries[e].reporting
  ==>
  var held : boolean;
  var code : Status;
  begin
    entries[e].reporting := false;
    entries[e].sent := entries[e].sent + 1;
    if (RULE_SEEN_ANSWER ? entries[e].last_age != ANSWERED : entries[e].last_age < DRAIN) then
      entries[e].older_seen := true;
    endif;
    if RULE_OLDER_DRAIN & entries[e].last_age < entries[e].old_age then
      entries[e].old_age := entries[e].last_age;
    endif;
    entries[e].last_age := entries[e].report_age;
    if !RULE_REPORT_FIRST & entries[e].early then
      entries[e].last_age := ANSWERED;
    endif;
    undefine entries[e].report_age;
    undefine entries[e].early;
    held := entries[e].held_nack;
    if held then
      code := entries[e].held_code;
    endif;
    entries[e].held_nack := false;
    undefine entries[e].held_code;

    -- a NACK that overtook the report counts as arriving just after it
    if held then
      entries[e].last_age := ANSWERED;
    endif;
    if entries[e].state = E_SEND then
      if entries[e].acked then
        finish(e, S_OK);
      elsif held then
        entries[e].state := E_WAIT;
        take_nack(e, code);
      else
        entries[e].state := E_WAIT;
      endif;
    endif;
  end;

  rule "cancel resend"
    entries[e].state = E_SEND & entries[e].acked & preps[e].valid
  ==>
  begin
    clear_prep(e);
    finish(e, S_OK);
  end;

  rule "timeout"
    entries[e].state = E_WAIT
  ==>
  begin
    if entries[e].sent = RETRY then
      finish(e, S_TIMEOUT);
    elsif kind(entries[e].op) = K_MBX & entries[e].first_age > STOP then
      finish(e, S_TIMEOUT);
    else
      request_resend(e);
    endif;
  end;

  rule "backoff done"
    entries[e].state = E_BACKOFF
  ==>
  begin
    request_resend(e);
  end;

  rule "drained"
    entries[e].state = E_DRAIN & drained(e)
  ==>
  begin
    complete(entries[e].op, entries[e].result);
    clear_entry(e);
  end;
endruleset;

ruleset s : BwdSlot do
  rule "answer arrives"
    bwd[s].valid
  ==>
  var a : Pkt;
  var e : EntryId;
  begin
    a := bwd[s];
    clear_pkt(bwd[s]);
    e := a.idx;

    if RULE_INC_ECHO & a.inc != tx_inc then
      -- answer to a packet sent before the reset
    elsif entries[e].state = E_FREE | entries[e].gen != a.gen then
      -- stale
    elsif entries[e].sent = 0 then
      error "answer for an entry that never sent";
    elsif a.att > entries[e].att then
      error "answer for an attempt not yet assigned";
    else
      -- only the newest recorded copy is matched, answers to older ones are ignored
      if a.att = entries[e].sent then
        entries[e].last_age := ANSWERED;
      elsif !RULE_REPORT_FIRST & entries[e].reporting & a.att = entries[e].att then
        entries[e].last_age := ANSWERED;
        entries[e].early := true;
      endif;

      if a.kind = P_ACK then
        switch entries[e].state
          case E_WAIT, E_BACKOFF:
            finish(e, S_OK);
          case E_SEND:
            if RULE_RESEND_HOLD then
              entries[e].acked := true;
            else
              finish(e, S_OK);
            endif;
          case E_DRAIN:
            entries[e].result := S_OK;
        endswitch;
      elsif a.att = entries[e].att & entries[e].state = E_WAIT then
        take_nack(e, a.code);
      elsif RULE_REPORT_FIRST & a.att = entries[e].att & entries[e].reporting then
        entries[e].held_nack := true;
        entries[e].held_code := a.code;
      endif;
    endif;
  end;
endruleset;

-- FABRIC
ruleset s : FwdSlot do
  rule "lose request"
    fwd[s].valid
  ==>
  begin
    clear_pkt(fwd[s]);
  end;

  rule "duplicate request"
    FABRIC_DUP & fwd[s].valid & fwd_free()
  ==>
  begin
    send_fwd(fwd[s]);
  end;
endruleset;

ruleset s : BwdSlot do
  rule "lose answer"
    bwd[s].valid
  ==>
  begin
    clear_pkt(bwd[s]);
  end;
endruleset;

-- RECEIVER
procedure dedup_look(h : HoldSlot);
var hit : boolean;
var occ : 0..WAYS;
begin
  hit := false;
  occ := 0;
  -- age is judged at the head arrival stamp
  for w : Way do
    if ways[w].valid & (RULE_WAY_MARGIN ? ways[w].age <= L + H : ways[w].age < L + held[h].age) then
      occ := occ + 1;
    endif;
    if ways[w].valid & ways[w].age < L + held[h].age then
      if !ways[w].foreign & ways[w].inc = held[h].pkt.inc
         & ways[w].idx = held[h].pkt.idx & ways[w].gen = held[h].pkt.gen then
        hit := true;
      endif;
    endif;
  endfor;
  held[h].looked := true;
  held[h].ram_hit := hit;
  held[h].ram_occ := occ;
end;

function pend_count() : 0..PENDING;
var n : 0..PENDING;
begin
  n := 0;
  for p : PendId do
    if pend[p].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function pend_free() : boolean;
begin
  return exists p : PendId do !pend[p].valid endexists;
end;

procedure pend_insert(is_foreign : boolean; pk : Pkt);
var done : boolean;
begin
  done := false;
  for p : PendId do
    if !done & !pend[p].valid then
      undefine pend[p];
      pend[p].valid := true;
      pend[p].foreign := is_foreign;
      pend[p].delivered := false;
      pend[p].age := 0;
      for h : HoldSlot do
        pend[p].keep[h] := false;
      endfor;
      if !is_foreign then
        pend[p].op := pk.op;
        pend[p].inc := pk.inc;
        pend[p].idx := pk.idx;
        pend[p].gen := pk.gen;
        pend[p].att := pk.att;
      endif;
      done := true;
    endif;
  endfor;
  assert done "pending table overflow";
end;

procedure way_write(p : PendId);
var done : boolean;
begin
  done := false;
  for w : Way do
    if !done & (!ways[w].valid | ways[w].age > (RULE_WAY_MARGIN ? L + H : L - 1)) then
      undefine ways[w];
      ways[w].valid := true;
      ways[w].foreign := pend[p].foreign;
      if !pend[p].foreign then
        ways[w].inc := pend[p].inc;
        ways[w].idx := pend[p].idx;
        ways[w].gen := pend[p].gen;
      endif;
      ways[w].age := 0;
      done := true;
    endif;
  endfor;
  if !done then
    error "no free dedup way for a delivered message";
  endif;
end;

ruleset s : FwdSlot do
  rule "request arrives"
    fwd[s].valid
    & exists h : HoldSlot do !held[h].valid endexists
  ==>
  var p : Pkt;
  var placed : boolean;
  begin
    p := fwd[s];
    clear_pkt(fwd[s]);
    placed := false;
    if kind(p.op) = K_MBX & RULE_RX_QUIET & rx_quiet < L then
      -- dropped after a receiver reset
    else
      for h : HoldSlot do
        if !placed & !held[h].valid then
          undefine held[h];
          held[h].valid := true;
          held[h].pkt := p;
          undefine held[h].pkt.age;
          held[h].age := 0;
          held[h].looked := false;
          held[h].writing := false;
          placed := true;
        endif;
      endfor;
    endif;
  end;
endruleset;

ruleset h : HoldSlot do
  rule "dedup read"
    held[h].valid & kind(held[h].pkt.op) = K_MBX & !held[h].looked
  ==>
  begin
    dedup_look(h);
  end;

  rule "mailbox decide"
    held[h].valid & kind(held[h].pkt.op) = K_MBX & held[h].looked
  ==>
  var pk : Pkt;
  var in_pend : boolean;
  var pend_done : boolean;
  var occ : 0..WAYS + PENDING;
  begin
    pk := held[h].pkt;
    in_pend := false;
    pend_done := false;
    for p : PendId do
      if pend[p].valid & !pend[p].foreign & pend[p].inc = pk.inc
         & pend[p].idx = pk.idx & pend[p].gen = pk.gen then
        in_pend := true;
        pend_done := pend[p].delivered;
      endif;
    endfor;
    occ := held[h].ram_occ;
    if RULE_PENDING_WAY then
      occ := occ + pend_count();
    endif;

    if held[h].ram_hit | pend_done then
      send_bwd(P_ACK, pk, S_OK);
      clear_held(h);
    elsif in_pend then
      clear_held(h);
    elsif occ >= WAYS then
      send_bwd(P_NACK, pk, S_BUSY);
      clear_held(h);
    elsif ring_used = RING then
      send_bwd(P_NACK, pk, S_FULL);
      clear_held(h);
    elsif pend_free() then
      ring_used := ring_used + 1;
      pend_insert(false, pk);
      clear_held(h);
    else
      error "pending table full";
    endif;
  end;

  rule "data decide"
    held[h].valid & kind(held[h].pkt.op) != K_MBX & !held[h].writing
  ==>
  var pk : Pkt;
  begin
    pk := held[h].pkt;
    if kind(pk.op) = K_READ
       & !(rd_open & rd_gen = pk.rgen & (!RULE_TWO_INC | pk.rinc = rx_inc)) then
      send_bwd(P_NACK, pk, S_STALE);
      clear_held(h);
    else
      held[h].writing := true;
      held[h].wage := 0;
    endif;
  end;

  rule "data page fault"
    held[h].valid & kind(held[h].pkt.op) = K_WRITE & !held[h].writing
  ==>
  begin
    send_bwd(P_NACK, held[h].pkt, S_FAULT);
    clear_held(h);
  end;

  rule "data written"
    held[h].valid & held[h].writing
  ==>
  var pk : Pkt;
  begin
    pk := held[h].pkt;
    if ops[pk.op].state = O_DONE then
      error "data written after its completion";
    endif;
    ops[pk.op].written := true;
    if kind(pk.op) = K_WRITE then
      mem := write_value(pk.op);
    else
      if rd_op != pk.op then
        error "stale READ_RESP placed in a newer read";
      endif;
      rd_full := true;
      if !RULE_CLOSE_DRAINED then
        rd_open := false;
      endif;
    endif;
    send_bwd(P_ACK, pk, S_OK);
    clear_held(h);
  end;
endruleset;

ruleset p : PendId do
  rule "slot written"
    pend[p].valid & !pend[p].delivered
  ==>
  var pk : Pkt;
  begin
    way_write(p);
    if FOREIGN_RING | !pend[p].foreign then
      ring_full := ring_full + 1;
    endif;
    if !pend[p].foreign then
      ops[pend[p].op].enq := ops[pend[p].op].enq + 1;
      if ops[pend[p].op].enq > 1 then
        error "mailbox message enqueued twice";
      endif;
      if ops[pend[p].op].state = O_DONE then
        error "mailbox message enqueued after its completion";
      endif;
      undefine pk;
      pk.op := pend[p].op;
      pk.idx := pend[p].idx;
      pk.gen := pend[p].gen;
      pk.att := pend[p].att;
      pk.inc := pend[p].inc;
      send_bwd(P_ACK, pk, S_OK);
    endif;

    -- keep the entry for lookups that read the RAM before this write
    pend[p].delivered := true;
    undefine pend[p].age;
    for h : HoldSlot do
      pend[p].keep[h] := RULE_PENDING_KEEP & held[h].valid & held[h].looked;
    endfor;
    if forall h : HoldSlot do !pend[p].keep[h] endforall then
      clear_pend(p);
    endif;
  end;

  rule "slot write fault"
    pend[p].valid & !pend[p].delivered & !pend[p].foreign
  ==>
  var pk : Pkt;
  begin
    undefine pk;
    pk.op := pend[p].op;
    pk.idx := pend[p].idx;
    pk.gen := pend[p].gen;
    pk.att := pend[p].att;
    pk.inc := pend[p].inc;
    send_bwd(P_NACK, pk, S_FAULT);
    ring_used := ring_used - 1;
    clear_pend(p);
  end;

  rule "pending released"
    pend[p].valid & pend[p].delivered
    & forall h : HoldSlot do !pend[p].keep[h] endforall
  ==>
  begin
    clear_pend(p);
  end;
endruleset;

rule "foreign message"
  foreign < NUM_FOREIGN & pend_free() & !(RULE_RX_QUIET & rx_quiet < L)
==>
var occ : 0..WAYS + PENDING;
var pk : Pkt;
begin
  occ := 0;
  for w : Way do
    if ways[w].valid & ways[w].age <= (RULE_WAY_MARGIN ? L + H : L - 1) then
      occ := occ + 1;
    endif;
  endfor;
  if RULE_PENDING_WAY then
    occ := occ + pend_count();
  endif;
  foreign := foreign + 1;
  if occ < WAYS & (!FOREIGN_RING | ring_used < RING) then
    undefine pk;
    if FOREIGN_RING then
      ring_used := ring_used + 1;
    endif;
    pend_insert(true, pk);
  endif;
end;

-- the chunk closes when full or when the read timeout runs out
rule "read chunk closes"
  rd_open & (rd_full | ops[rd_op].state = O_DONE | ops[rd_op].state = O_ABORT)
  & (!RULE_CLOSE_DRAINED
     | forall h : HoldSlot do !(held[h].valid & held[h].writing) endforall)
==>
begin
  rd_open := false;
  rd_full := false;
end;

rule "software reads a slot"
  ring_full > 0
==>
begin
  ring_full := ring_full - 1;
  ring_used := ring_used - 1;
end;

ruleset w : Way do
  rule "sweep"
    ways[w].valid & ways[w].age >= (RULE_SWEEP_MARGIN ? L + H + 1 : L)
  ==>
  begin
    clear_way(w);
  end;
endruleset;

-- RESETS
rule "sender reset"
  tx_resets < MAX_TX_RESET
==>
begin
  tx_resets := tx_resets + 1;
  tx_inc := tx_inc + 1;
  for o : OpId do
    if ops[o].state = O_ACTIVE then
      ops[o].state := O_ABORT;
    endif;
  endfor;
  for e : EntryId do
    clear_entry(e);
    clear_prep(e);
    gen_next[e] := 0;
  endfor;
  tx_quiet := (RULE_TX_QUIET ? 0 : DRAIN);
end;

rule "receiver reset"
  rx_resets < MAX_RX_RESET
==>
begin
  rx_resets := rx_resets + 1;
  rx_inc := rx_inc + 1;
  rx_quiet := 0;
  for h : HoldSlot do
    clear_held(h);
  endfor;
  for p : PendId do
    clear_pend(p);
  endfor;
  for w : Way do
    clear_way(w);
  endfor;
  ring_used := 0;
  ring_full := 0;
  rd_open := false;
  rd_full := false;
  undefine rd_op;
  undefine rd_gen;
  rd_next := 0;
end;

-- TIME
rule "tick"
  forall s : FwdSlot do !fwd[s].valid | fwd[s].age < W endforall
  & forall h : HoldSlot do !(held[h].valid & held[h].writing & held[h].wage = M) endforall
  & forall p : PendId do !(pend[p].valid & !pend[p].delivered & pend[p].age = M) endforall
==>
begin
  for s : FwdSlot do
    if fwd[s].valid then
      fwd[s].age := fwd[s].age + 1;
    endif;
  endfor;

  for h : HoldSlot do
    if held[h].valid then
      if held[h].writing then
        held[h].wage := held[h].wage + 1;
      elsif held[h].age = H & RULE_HOLD_DROP then
        clear_held(h);
      elsif held[h].age <= H then
        held[h].age := held[h].age + 1;
      endif;
    endif;
  endfor;

  for p : PendId do
    if pend[p].valid & !pend[p].delivered then
      pend[p].age := pend[p].age + 1;
    endif;
  endfor;

  for w : Way do
    if ways[w].valid & ways[w].age < DEDUP_MAX then
      ways[w].age := ways[w].age + 1;
    endif;
  endfor;

  for e : EntryId do
    if entries[e].state != E_FREE & entries[e].sent > 0 then
      if entries[e].first_age <= STOP then
        entries[e].first_age := entries[e].first_age + 1;
      endif;
      if entries[e].last_age < DRAIN then
        entries[e].last_age := entries[e].last_age + 1;
      endif;
      if entries[e].old_age < DRAIN then
        entries[e].old_age := entries[e].old_age + 1;
      endif;
      if entries[e].reporting & entries[e].report_age < DRAIN then
        entries[e].report_age := entries[e].report_age + 1;
      endif;
    endif;
  endfor;

  if rx_quiet < L then
    rx_quiet := rx_quiet + 1;
  endif;
  if tx_quiet < DRAIN then
    tx_quiet := tx_quiet + 1;
  endif;
end;

-- START
startstate
begin
  for o : OpId do
    undefine ops[o];
    ops[o].state := O_IDLE;
    ops[o].enq := 0;
    ops[o].written := false;
  endfor;
  for e : EntryId do
    clear_entry(e);
    clear_prep(e);
    gen_next[e] := 0;
  endfor;
  tx_inc := 0;
  tx_resets := 0;
  tx_quiet := DRAIN;
  for s : FwdSlot do
    clear_pkt(fwd[s]);
  endfor;
  for s : BwdSlot do
    clear_pkt(bwd[s]);
  endfor;
  rx_inc := 0;
  rx_resets := 0;
  rx_quiet := L;
  for h : HoldSlot do
    undefine held[h];
    held[h].valid := false;
  endfor;
  for p : PendId do
    clear_pend(p);
  endfor;
  for w : Way do
    clear_way(w);
  endfor;
  ring_used := 0;
  ring_full := 0;
  foreign := 0;
  mem := 0;
  last_ok := 0;
  rd_open := false;
  rd_full := false;
  undefine rd_op;
  undefine rd_gen;
  rd_next := 0;
end;

-- PROPERTIES
invariant "newer write data overwritten"
  mem >= last_ok;

invariant "attempts within the retry limit"
  forall e : EntryId do entries[e].state = E_FREE | entries[e].sent <= RETRY endforall;

function answered(c : Status) : boolean;
begin
  return exists s : BwdSlot do bwd[s].valid & bwd[s].kind = P_NACK & bwd[s].code = c endexists;
end;

function ended(c : Status) : boolean;
begin
  return exists o : OpId do ops[o].state = O_DONE & ops[o].status = c endexists;
end;

-- each cover is void in a configuration that cannot reach it
cover "NACK FULL sent" NUM_MBX = 0 | !FOREIGN_RING | answered(S_FULL);
cover "NACK BUSY sent" NUM_MBX = 0 | answered(S_BUSY);
cover "NACK FAULT sent" answered(S_FAULT) | NUM_MBX + NUM_WRITE = 0;
cover "NACK STALE sent" NUM_READ = 0 | answered(S_STALE);
cover "ended OK" ended(S_OK);
cover "ended TIMEOUT" ended(S_TIMEOUT);
cover "ended on a NACK" NUM_WRITE = 0
  | exists o : OpId do ops[o].state = O_DONE & ops[o].status != S_OK & ops[o].status != S_TIMEOUT endexists;
cover "message enqueued" NUM_MBX = 0 | exists o : OpId do ops[o].enq = 1 endexists;
cover "write data replaced" NUM_WRITE < 2 | last_ok = NUM_WRITE;
cover "NACK held for its departure report" NUM_MBX + NUM_WRITE = 0
  | exists e : EntryId do
      entries[e].state != E_FREE & entries[e].reporting & entries[e].held_nack
    endexists;
cover "resent message ended on its NACK code" NUM_MBX = 0 | NUM_FOREIGN = 0
  | exists o : OpId do
      kind(o) = K_MBX & ops[o].state = O_DONE & ops[o].status != S_OK & ops[o].status != S_TIMEOUT
    endexists;
cover "drain held by an older copy"
  exists e : EntryId do
    entries[e].state = E_DRAIN & entries[e].last_age = ANSWERED & entries[e].old_age < DRAIN
  endexists;

liveness "every operation ends"
  forall o : OpId do ops[o].state = O_DONE | ops[o].state = O_ABORT endforall;
