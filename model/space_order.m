const
  SOURCES: 3;
  CLASSES: 2;
  SHARE: 2;
  POOL: 4;
  STORE: SOURCES * SHARE + POOL;
  MIN_COST: 2;
  MAX_COST: 4;
  DESCRIPTORS: STORE / MIN_COST;
  WINDOW: (SHARE + POOL) / MIN_COST;

type
  source_t: 0..SOURCES-1;
  class_t: 0..CLASSES-1;
  cost_t: MIN_COST..MAX_COST;
  lease_t: 0..POOL;
  pages_t: 0..STORE;
  slot_t: 0..WINDOW-1;
  count_t: 0..WINDOW;
  entry_t: 0..DESCRIPTORS-1;
  depth_t: 0..DESCRIPTORS;

  -- a live packet is in the mesh, or in its pages at the egress
  packet_t: record
    stored: boolean;
    cost: cost_t;
  end;

  -- Numbers count from the oldest packet of the flow not yet delivered or retired, and
  -- move down by one each time that packet leaves.
  flow_t: record
    next: count_t;
    expected: count_t;
    packet: array [slot_t] of packet_t;
  end;

  ready_t: record
    valid: boolean;
    source: source_t;
    number: slot_t;
  end;

var
  lease: array [source_t] of lease_t;
  flow: array [source_t] of array [class_t] of flow_t;
  ready: array [class_t] of array [entry_t] of ready_t;
  discard: boolean;

-- the classes of a source share its space at the destination
function used(s: source_t): pages_t;
var n: pages_t;
begin
  n := 0;
  for k: class_t do
    for q: slot_t do
      if q < flow[s][k].next then
        n := n + flow[s][k].packet[q].cost;
      end;
    end;
  end;
  return n;
end;

function free(s: source_t): pages_t;
begin
  return SHARE + lease[s] - used(s);
end;

function pool(): lease_t;
var n: lease_t;
begin
  n := POOL;
  for s: source_t do
    n := n - lease[s];
  end;
  return n;
end;

function stored_pages(): pages_t;
var n: pages_t;
begin
  n := 0;
  for s: source_t do
    for k: class_t do
      for q: slot_t do
        if q < flow[s][k].next then
          if flow[s][k].packet[q].stored then
            n := n + flow[s][k].packet[q].cost;
          end;
        end;
      end;
    end;
  end;
  return n;
end;

function stored_packets(): depth_t;
var n: depth_t;
begin
  n := 0;
  for s: source_t do
    for k: class_t do
      for q: slot_t do
        if q < flow[s][k].next then
          if flow[s][k].packet[q].stored then
            n := n + 1;
          end;
        end;
      end;
    end;
  end;
  return n;
end;

function ready_depth(k: class_t): depth_t;
var n: depth_t;
begin
  n := 0;
  for i: entry_t do
    if ready[k][i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function ready_empty(): boolean;
begin
  return forall k: class_t do !ready[k][0].valid end;
end;

procedure clear_entry(k: class_t; i: entry_t);
begin
  undefine ready[k][i];
  ready[k][i].valid := false;
end;

procedure append(s: source_t; k: class_t);
var n: depth_t;
begin
  n := ready_depth(k);
  assert n < DESCRIPTORS "ready queue longer than the descriptors";
  ready[k][n].valid := true;
  ready[k][n].source := s;
  ready[k][n].number := flow[s][k].expected;
  flow[s][k].expected := flow[s][k].expected + 1;
end;

-- The oldest packet of the flow leaves, delivered or retired, and its ack returns its
-- pages to the source at once.
procedure leave(s: source_t; k: class_t; q: slot_t);
begin
  alias f: flow[s][k] do
    assert q = 0 & f.next > 0 "packet leaves ahead of an older packet of its flow";
    for k: 0..WINDOW-2 do
      f.packet[k] := f.packet[k+1];
    end;
    undefine f.packet[WINDOW-1];
    f.next := f.next - 1;
    if f.expected > 0 then
      f.expected := f.expected - 1;
    end;
  end;
  for i: entry_t do
    if ready[k][i].valid & ready[k][i].source = s then
      ready[k][i].number := ready[k][i].number - 1;
    end;
  end;
end;

procedure pop_ready(k: class_t);
var s: source_t; q: slot_t;
begin
  s := ready[k][0].source;
  q := ready[k][0].number;
  for i: 0..DESCRIPTORS-2 do
    ready[k][i] := ready[k][i+1];
  end;
  clear_entry(k, DESCRIPTORS-1);
  leave(s, k, q);
end;

-- rule guards

function may_land(s: source_t; k: class_t; q: slot_t): boolean;
begin
  return q < flow[s][k].next & !flow[s][k].packet[q].stored;
end;

function may_append(s: source_t; k: class_t): boolean;
begin
  return flow[s][k].expected < flow[s][k].next
       & flow[s][k].packet[flow[s][k].expected].stored;
end;

startstate
begin
  for s: source_t do
    lease[s] := 0;
    for k: class_t do
      flow[s][k].next := 0;
      flow[s][k].expected := 0;
      undefine flow[s][k].packet;
    end;
  end;
  for k: class_t do
    for i: entry_t do
      clear_entry(k, i);
    end;
  end;
  discard := false;
end;

-- Space moves between the pool and a source in any amount, and only free lease goes
-- back. The message protocol that does this is checked in space_msg.

ruleset s: source_t; k: 1..POOL do
  rule "lease granted"
    pool() >= k
  ==>
  begin
    lease[s] := lease[s] + k;
  end;

  rule "lease returned"
    lease[s] >= k & free(s) >= k
  ==>
  begin
    lease[s] := lease[s] - k;
  end;
end;

ruleset s: source_t; k: class_t; c: cost_t do
  rule "head sent"
    free(s) >= c
  ==>
  begin
    alias f: flow[s][k] do
      assert f.next < WINDOW "more packets live in one flow than its space allows";
      f.packet[f.next].stored := false;
      f.packet[f.next].cost := c;
      f.next := f.next + 1;
    end;
  end;
end;

-- egress

-- any packet in the mesh may land next
ruleset s: source_t; k: class_t; q: slot_t do
  rule "head decided"
    may_land(s, k, q)
  ==>
  begin
    alias f: flow[s][k] do
      assert q >= f.expected "head behind the expected number";
      if q = f.expected & discard then
        leave(s, k, q);
      else
        assert stored_pages() + f.packet[q].cost <= STORE "store over capacity";
        assert stored_packets() < DESCRIPTORS "descriptors exhausted";
        f.packet[q].stored := true;
        if q = f.expected then
          append(s, k);
        end;
      end;
    end;
  end;
end;

ruleset s: source_t; k: class_t do
  rule "waiting packet expected"
    may_append(s, k)
  ==>
  begin
    if discard then
      leave(s, k, flow[s][k].expected);
    else
      append(s, k);
    end;
  end;
end;

-- the reader may take any class, which covers every choice of the egress tiers
ruleset k: class_t do
  rule "packet delivered"
    !discard & ready[k][0].valid
  ==>
  begin
    pop_ready(k);
  end;
end;

rule "stall limit reached"
  !discard & !ready_empty()
==>
begin
  discard := true;
  for k: class_t do
    while ready[k][0].valid do
      pop_ready(k);
    end;
  end;
end;

rule "discard ends"
  discard
==>
begin
  discard := false;
end;

-- properties

function progress_possible(): boolean;
begin
  return !ready_empty() | discard
       | exists s: source_t do
           exists k: class_t do
             may_append(s, k) | exists q: slot_t do may_land(s, k, q) end
           end
         end;
end;

function work_left(): boolean;
begin
  return discard | exists s: source_t do exists k: class_t do flow[s][k].next > 0 end end;
end;

invariant "store within capacity and descriptors"
  stored_pages() <= STORE & stored_packets() <= DESCRIPTORS;

invariant "no source uses more than it holds"
  forall s: source_t do
    used(s) <= SHARE + lease[s]
  end;

invariant "ready queues empty in discard"
  discard -> ready_empty();

invariant "ready queues hold the appended packets in order"
  forall k: class_t do
    forall i: entry_t do
      ready[k][i].valid ->
        ready[k][i].number < flow[ready[k][i].source][k].expected
        & flow[ready[k][i].source][k].packet[ready[k][i].number].stored
        & forall j: entry_t do
            (j < i & ready[k][j].valid & ready[k][j].source = ready[k][i].source)
            -> ready[k][j].number < ready[k][i].number
          end
    end
  end;

invariant "no deadlock"
  work_left() -> progress_possible();

liveness "every packet sent can be delivered or retired"
  forall s: source_t do forall k: class_t do flow[s][k].next = 0 end end;
