const
  SOURCES: 2;
  SEQ_MOD: 4;
  MAX_LEN: 2;
  RES_LEN: 1;
  REGION: 2;
  DESCRIPTORS: 2;
  ADAPTIVE_SLOTS: 2;
  ESCAPE_DEPTH: 2;
  READY_DEPTH: 4;
  ACK_MAX: 2;
  COUNT_MAX: 2;
  ROUND: 3;

type
  src_t: 0..SOURCES-1;
  seq_t: 0..SEQ_MOD-1;
  len_t: 1..MAX_LEN;
  count_t: 0..SEQ_MOD;
  ack_count_t: 0..ACK_MAX;
  mode_t: enum {OPEN, ORDERED, RESERVED, WAIT};
  ghost_t: enum {FREE, LIVE, DONE};
  slot_state_t: enum {EMPTY, HELD, QUEUED};
  run_t: enum {NONE, RETIRING, CLOSED};

  packet_t: record
    valid: boolean;
    src: src_t;
    seq: seq_t;
    mode: mode_t;
    len: len_t;
    err: boolean;
  end;

  source_t: record
    next_seq: seq_t;
    open_count: count_t;
    ordered_count: count_t;
    reserved_count: count_t;
    res_held: boolean;
    pending: boolean;
    pending_len: len_t;
    waited: boolean;
    budget: 0..ROUND;
  end;

  acks_t: record
    seq_open: ack_count_t;
    seq_ordered: ack_count_t;
    seq_reserved: ack_count_t;
    release: ack_count_t;
    both: ack_count_t;
  end;

  slot_t: record
    state: slot_state_t;
    seq: seq_t;
    dropped: boolean;
  end;

  entry_t: record
    valid: boolean;
    src: src_t;
    seq: seq_t;
    reserved: boolean;
    len: len_t;
    drop: boolean;
  end;

var
  source: array [src_t] of source_t;
  acks: array [src_t] of acks_t;

  adaptive: array [0..ADAPTIVE_SLOTS-1] of packet_t;
  escape_path: array [src_t] of packet_t;
  landing_adaptive: packet_t;
  landing_escape: array [0..ESCAPE_DEPTH-1] of packet_t;

  expected: array [src_t] of seq_t;
  slot: array [src_t] of slot_t;
  region_free: 0..REGION;
  desc_free: 0..DESCRIPTORS;
  ready: array [0..READY_DEPTH-1] of entry_t;
  discard: boolean;
  age_set: boolean;
  escape_older: boolean;

  status: array [src_t] of array [seq_t] of ghost_t;
  oldest: array [src_t] of seq_t;
  run: array [src_t] of run_t;

-- helpers

function next(s: seq_t): seq_t;
begin
  return (s + 1) % SEQ_MOD;
end;

function outstanding(s: src_t): count_t;
begin
  return source[s].open_count + source[s].ordered_count + source[s].reserved_count;
end;

function unsequenced(s: src_t): count_t;
begin
  return (source[s].next_seq + SEQ_MOD - expected[s]) % SEQ_MOD;
end;

function in_window(p: packet_t; s: src_t): boolean;
begin
  return !p.valid | p.src != s
       | (p.seq + SEQ_MOD - expected[s]) % SEQ_MOD < unsequenced(s);
end;

-- whether the flow is idle depends on the cycles of its sends, so it is chosen freely
function decide(s: src_t; idle: boolean): mode_t;
begin
  if outstanding(s) >= COUNT_MAX then
    return WAIT;
  end;
  if outstanding(s) = 0 & !source[s].waited & idle then
    return OPEN;
  end;
  if source[s].open_count = 0 & source[s].reserved_count = 0 then
    return ORDERED;
  end;
  if !source[s].res_held & source[s].pending_len <= RES_LEN then
    return RESERVED;
  end;
  return WAIT;
end;

procedure clear_packet(var p: packet_t);
begin
  undefine p;
  p.valid := false;
end;

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_slot(var t: slot_t);
begin
  undefine t;
  t.state := EMPTY;
end;

function ready_count(): 0..READY_DEPTH;
var n: 0..READY_DEPTH;
begin
  n := 0;
  for i: 0..READY_DEPTH-1 do
    if ready[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function escape_count(): 0..ESCAPE_DEPTH;
var n: 0..ESCAPE_DEPTH;
begin
  n := 0;
  for i: 0..ESCAPE_DEPTH-1 do
    if landing_escape[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function queued_pages(): 0..READY_DEPTH * MAX_LEN;
var n: 0..READY_DEPTH * MAX_LEN;
begin
  n := 0;
  for i: 0..READY_DEPTH-1 do
    if ready[i].valid & !ready[i].reserved then
      n := n + ready[i].len;
    end;
  end;
  return n;
end;

function in_order(p: packet_t): boolean;
begin
  return p.valid & p.mode != RESERVED;
end;

function fits(p: packet_t): boolean;
begin
  return region_free >= p.len & desc_free > 0;
end;

-- ack channel

procedure send_seq_ack(s: src_t; m: mode_t);
begin
  switch m
  case OPEN:
    assert acks[s].seq_open < ACK_MAX "ack channel bound";
    acks[s].seq_open := acks[s].seq_open + 1;
  case ORDERED:
    assert acks[s].seq_ordered < ACK_MAX "ack channel bound";
    acks[s].seq_ordered := acks[s].seq_ordered + 1;
  else
    assert acks[s].seq_reserved < ACK_MAX "ack channel bound";
    acks[s].seq_reserved := acks[s].seq_reserved + 1;
  end;
end;

procedure send_release(s: src_t);
begin
  assert acks[s].release < ACK_MAX "ack channel bound";
  acks[s].release := acks[s].release + 1;
end;

procedure send_both(s: src_t);
begin
  assert acks[s].both < ACK_MAX "ack channel bound";
  acks[s].both := acks[s].both + 1;
end;

-- delivery checks against the ghost record of every packet sent

procedure advance_oldest(s: src_t);
begin
  while status[s][oldest[s]] = DONE do
    status[s][oldest[s]] := FREE;
    oldest[s] := next(oldest[s]);
  end;
end;

procedure consume_in_order(s: src_t; q: seq_t);
begin
  assert status[s][q] = LIVE "packet consumed twice or never sent";
  assert q = oldest[s] "packet delivered ahead of an earlier one";
  status[s][q] := DONE;
  advance_oldest(s);
end;

procedure consume_dropped(s: src_t; q: seq_t);
begin
  assert status[s][q] = LIVE "dropped packet retired twice or never sent";
  status[s][q] := DONE;
  advance_oldest(s);
end;

-- Fates are decided in sequence order, so a flow's packets retired in one discard period
-- must form one run. A delivery after the run closes it, and a later retirement fails.
procedure note_retired(s: src_t);
begin
  assert run[s] != CLOSED "packets retired in one discard period are not consecutive";
  run[s] := RETIRING;
end;

procedure note_delivered(s: src_t);
begin
  if run[s] = RETIRING then
    run[s] := CLOSED;
  end;
end;

-- ready fifo

procedure append_ready(s: src_t; q: seq_t; reserved: boolean; len: len_t; drop: boolean);
var n: 0..READY_DEPTH;
begin
  n := ready_count();
  assert n < READY_DEPTH "ready fifo overflow";
  ready[n].valid := true;
  ready[n].src := s;
  ready[n].seq := q;
  ready[n].reserved := reserved;
  ready[n].len := len;
  ready[n].drop := drop;
end;

procedure pop_ready();
begin
  for i: 0..READY_DEPTH-2 do
    ready[i] := ready[i+1];
  end;
  clear_entry(ready[READY_DEPTH-1]);
end;

-- The packet at the head of the ready fifo leaves, delivered or dropped. The fifo is empty
-- when discard ends, so an entry dropped outside discard carries an error tail and is
-- retired outside any discard period.
procedure output_head();
var s: src_t;
begin
  s := ready[0].src;
  consume_in_order(s, ready[0].seq);
  if discard then
    note_retired(s);
  elsif !ready[0].drop then
    note_delivered(s);
  end;
  if ready[0].reserved then
    assert slot[s].state = QUEUED "reserved packet left without its slot";
    clear_slot(slot[s]);
    send_release(s);
  else
    region_free := region_free + ready[0].len;
    desc_free := desc_free + 1;
  end;
  pop_ready();
end;

-- Expected number advances, then the slot is checked. A slot that becomes expected is
-- always appended, and is queued as a drop if it carries an error tail or the port is in
-- discard at that moment.
procedure promote(s: src_t);
begin
  if slot[s].state = HELD & slot[s].seq = expected[s] then
    append_ready(s, slot[s].seq, true, 1, slot[s].dropped | discard);
    slot[s].state := QUEUED;
    undefine slot[s].seq;
    undefine slot[s].dropped;
    send_seq_ack(s, RESERVED);
    expected[s] := next(expected[s]);
  end;
end;

-- landing fronts and their age order

procedure forget_age();
begin
  age_set := false;
  undefine escape_older;
end;

procedure settle_age(older: boolean);
begin
  if in_order(landing_adaptive) & in_order(landing_escape[0]) then
    if !age_set then
      age_set := true;
      escape_older := older;
    end;
  else
    forget_age();
  end;
end;

procedure pop_escape();
var i: 0..ESCAPE_DEPTH;
begin
  i := 0;
  while i + 1 < ESCAPE_DEPTH do
    landing_escape[i] := landing_escape[i+1];
    i := i + 1;
  end;
  clear_packet(landing_escape[ESCAPE_DEPTH-1]);
  forget_age();
end;

procedure take_front(from_escape: boolean);
begin
  if from_escape then
    pop_escape();
  else
    clear_packet(landing_adaptive);
    forget_age();
  end;
end;

-- adaptive packets in flight are kept packed to the front
procedure sort_adaptive();
var i: 0..ADAPTIVE_SLOTS;
begin
  i := 0;
  while i + 1 < ADAPTIVE_SLOTS do
    if !adaptive[i].valid & adaptive[i+1].valid then
      adaptive[i] := adaptive[i+1];
      clear_packet(adaptive[i+1]);
    end;
    i := i + 1;
  end;
end;

-- a head at a landing front reaches the decision stage
procedure decide_head(p: packet_t; from_escape: boolean);
var s: src_t;
begin
  s := p.src;
  if p.mode = RESERVED then
    assert slot[s].state = EMPTY "reserved packet found its slot in use";
    if discard & p.seq = expected[s] then
      consume_dropped(s, p.seq);
      note_retired(s);
      send_both(s);
      expected[s] := next(expected[s]);
      promote(s);
    else
      slot[s].state := HELD;
      slot[s].seq := p.seq;
      slot[s].dropped := p.err;
      promote(s);
    end;
  else
    assert p.seq = expected[s] "unreserved head out of order";
    if discard then
      consume_dropped(s, p.seq);
      note_retired(s);
    else
      append_ready(s, p.seq, false, p.len, false);
      region_free := region_free - p.len;
      desc_free := desc_free - 1;
    end;
    send_seq_ack(s, p.mode);
    expected[s] := next(expected[s]);
    promote(s);
  end;
  take_front(from_escape);
end;

-- the oldest waiting in-order head holds back every later one
function may_admit(from_escape: boolean): boolean;
var p: packet_t;
begin
  if from_escape then
    p := landing_escape[0];
  else
    p := landing_adaptive;
  end;
  if !p.valid then
    return false;
  end;
  if p.mode = RESERVED | discard then
    return true;
  end;
  if !fits(p) then
    return false;
  end;
  if age_set then
    return escape_older = from_escape;
  end;
  return true;
end;

function inorder_blocked(): boolean;
begin
  return (in_order(landing_adaptive) & !fits(landing_adaptive))
       | (in_order(landing_escape[0]) & !fits(landing_escape[0]));
end;

function quiescent(): boolean;
begin
  return forall s: src_t do
    !source[s].pending & outstanding(s) = 0 & !source[s].res_held
    & forall q: seq_t do status[s][q] = FREE end
  end
  & !ready[0].valid & !discard;
end;

startstate
begin
  for s: src_t do
    source[s].next_seq := 0;
    source[s].open_count := 0;
    source[s].ordered_count := 0;
    source[s].reserved_count := 0;
    source[s].res_held := false;
    source[s].pending := false;
    undefine source[s].pending_len;
    source[s].waited := false;
    -- source 0 offers one packet more than the count limit, source 1 one less to bound the run
    source[s].budget := ROUND - s;
    acks[s].seq_open := 0;
    acks[s].seq_ordered := 0;
    acks[s].seq_reserved := 0;
    acks[s].release := 0;
    acks[s].both := 0;
    clear_packet(escape_path[s]);
    expected[s] := 0;
    clear_slot(slot[s]);
    for q: seq_t do
      status[s][q] := FREE;
    end;
    oldest[s] := 0;
    run[s] := NONE;
  end;
  for i: 0..ADAPTIVE_SLOTS-1 do
    clear_packet(adaptive[i]);
  end;
  clear_packet(landing_adaptive);
  for i: 0..ESCAPE_DEPTH-1 do
    clear_packet(landing_escape[i]);
  end;
  region_free := REGION;
  desc_free := DESCRIPTORS;
  for i: 0..READY_DEPTH-1 do
    clear_entry(ready[i]);
  end;
  discard := false;
  forget_age();
end;

-- ingress and admission

ruleset s: src_t; len: len_t do
  rule "frame presented"
    !source[s].pending & source[s].budget > 0
  ==>
  begin
    source[s].budget := source[s].budget - 1;
    source[s].pending := true;
    source[s].pending_len := len;
    source[s].waited := false;
  end;
end;

ruleset s: src_t do
  rule "head must wait"
    source[s].pending & !source[s].waited & decide(s, true) = WAIT
  ==>
  begin
    source[s].waited := true;
  end;
end;

ruleset s: src_t; err: boolean; idle: boolean do
  rule "head sent"
    source[s].pending & decide(s, idle) != WAIT
    & status[s][source[s].next_seq] = FREE
    & (decide(s, idle) = RESERVED | !err)
    & (decide(s, idle) = ORDERED -> !escape_path[s].valid)
    & (decide(s, idle) != ORDERED -> !adaptive[ADAPTIVE_SLOTS-1].valid)
  ==>
  var p: packet_t;
  begin
    p.valid := true;
    p.src := s;
    p.seq := source[s].next_seq;
    p.mode := decide(s, idle);
    p.len := source[s].pending_len;
    p.err := err;

    status[s][p.seq] := LIVE;

    switch p.mode
    case OPEN:
      source[s].open_count := source[s].open_count + 1;
    case ORDERED:
      source[s].ordered_count := source[s].ordered_count + 1;
    else
      source[s].reserved_count := source[s].reserved_count + 1;
      source[s].res_held := true;
    end;
    source[s].next_seq := next(source[s].next_seq);
    source[s].pending := false;
    undefine source[s].pending_len;
    source[s].waited := false;

    if p.mode = ORDERED then
      escape_path[s] := p;
    else
      adaptive[ADAPTIVE_SLOTS-1] := p;
      sort_adaptive();
    end;
  end;
end;

-- network

ruleset s: src_t; older: boolean do
  rule "escape path lands"
    escape_path[s].valid & !landing_escape[ESCAPE_DEPTH-1].valid
  ==>
  begin
    landing_escape[escape_count()] := escape_path[s];
    clear_packet(escape_path[s]);
    settle_age(older);
  end;
end;

ruleset i: 0..ADAPTIVE_SLOTS-1; older: boolean do
  rule "adaptive packet lands on the adaptive vc"
    adaptive[i].valid & !landing_adaptive.valid
  ==>
  begin
    landing_adaptive := adaptive[i];
    clear_packet(adaptive[i]);
    sort_adaptive();
    forget_age();
    settle_age(older);
  end;

  rule "adaptive packet lands on the escape vc"
    adaptive[i].valid & !landing_escape[ESCAPE_DEPTH-1].valid
  ==>
  begin
    landing_escape[escape_count()] := adaptive[i];
    clear_packet(adaptive[i]);
    sort_adaptive();
    settle_age(older);
  end;
end;

-- egress head decisions

ruleset from_escape: boolean; older: boolean do
  rule "head decision"
    may_admit(from_escape)
  ==>
  begin
    if from_escape then
      decide_head(landing_escape[0], true);
    else
      decide_head(landing_adaptive, false);
    end;
    settle_age(older);
  end;
end;

-- sink and discard

rule "sink takes a packet"
  !discard & ready[0].valid
==>
begin
  output_head();
end;

rule "discard drops a packet"
  discard & ready[0].valid
==>
begin
  output_head();
end;

rule "stall limit reached"
  !discard & (ready[0].valid | inorder_blocked())
==>
begin
  discard := true;
  for s: src_t do
    run[s] := NONE;
  end;
  if ready[0].valid then
    output_head();
  end;
end;

-- the port leaves discard only once the ready fifo has been emptied
rule "sink drains again"
  discard & !ready[0].valid
==>
begin
  discard := false;
end;

-- sources start another round once everything has drained, so numbers wrap

rule "next round"
  quiescent() & forall s: src_t do source[s].budget = 0 end
==>
begin
  for s: src_t do
    source[s].budget := ROUND - s;
    run[s] := NONE;
  end;
end;

-- acknowledgements reach the source

ruleset s: src_t do
  rule "sequenced ack, open"
    acks[s].seq_open > 0
  ==>
  begin
    assert source[s].open_count > 0 "open ack with nothing outstanding";
    source[s].open_count := source[s].open_count - 1;
    acks[s].seq_open := acks[s].seq_open - 1;
  end;

  rule "sequenced ack, ordered"
    acks[s].seq_ordered > 0
  ==>
  begin
    assert source[s].ordered_count > 0 "ordered ack with nothing outstanding";
    source[s].ordered_count := source[s].ordered_count - 1;
    acks[s].seq_ordered := acks[s].seq_ordered - 1;
  end;

  rule "sequenced ack, reserved"
    acks[s].seq_reserved > 0
  ==>
  begin
    assert source[s].reserved_count > 0 "reserved ack with nothing outstanding";
    source[s].reserved_count := source[s].reserved_count - 1;
    acks[s].seq_reserved := acks[s].seq_reserved - 1;
  end;

  rule "release ack"
    acks[s].release > 0
  ==>
  begin
    assert source[s].res_held "release without a reservation";
    source[s].res_held := false;
    acks[s].release := acks[s].release - 1;
  end;

  rule "sequenced and release ack"
    acks[s].both > 0
  ==>
  begin
    assert source[s].reserved_count > 0 "reserved ack with nothing outstanding";
    assert source[s].res_held "release without a reservation";
    source[s].reserved_count := source[s].reserved_count - 1;
    source[s].res_held := false;
    acks[s].both := acks[s].both - 1;
  end;
end;

-- properties

invariant "unsequenced packets stay below the sequence modulus"
  forall s: src_t do
    unsequenced(s) <= outstanding(s) & outstanding(s) <= COUNT_MAX
  end;

invariant "every packet in flight is ahead of the expected number"
  forall s: src_t do
    (forall i: 0..ADAPTIVE_SLOTS-1 do in_window(adaptive[i], s) end)
    & in_window(escape_path[s], s)
    & in_window(landing_adaptive, s)
    & (forall i: 0..ESCAPE_DEPTH-1 do in_window(landing_escape[i], s) end)
  end;

invariant "region pages conserved"
  region_free + queued_pages() = REGION;

liveness "the expected packet of every flow can always be sequenced"
  forall s: src_t do
    !(exists i: 0..ADAPTIVE_SLOTS-1 do adaptive[i].valid & adaptive[i].src = s
        & adaptive[i].seq = expected[s] end)
    & !(escape_path[s].valid & escape_path[s].seq = expected[s])
    & !(landing_adaptive.valid & landing_adaptive.src = s
        & landing_adaptive.seq = expected[s])
    & !(exists i: 0..ESCAPE_DEPTH-1 do landing_escape[i].valid & landing_escape[i].src = s
        & landing_escape[i].seq = expected[s] end)
  end;

liveness "every packet sent can be delivered or retired"
  quiescent();
