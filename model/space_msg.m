const
  SOURCES: 2;
  DESTS: 1;
  SHARE: 2;
  POOL: 4;
  STORE: SOURCES * SHARE + POOL;
  MIN_COST: 2;
  MAX_COST: 4;
  DESCRIPTORS: STORE / MIN_COST;
  WINDOW: (SHARE + POOL) / MIN_COST;

type
  source_t: 0..SOURCES-1;
  dest_t: 0..DESTS-1;
  cost_t: MIN_COST..MAX_COST;
  lease_t: 0..POOL;
  need_t: 0..MAX_COST;
  pages_t: 0..STORE;
  total_t: 0..SOURCES * (SHARE + POOL);
  balance_t: -STORE..STORE;
  count_t: 0..WINDOW;
  choice_t: 0..SOURCES;
  sink_t: enum {RUNNING, HALTED};

  -- packets sent and not yet acknowledged, by cost and in all, and their pages
  space_t: record
    live: array [cost_t] of count_t;
    packets: count_t;
    used: pages_t;
    lease: lease_t;
    requesting: boolean;
  end;

  head_t: record
    valid: boolean;
    dest: dest_t;
    cost: cost_t;
    asked: boolean;
  end;

  -- A recall sent while a grant is in flight arrives after it, and a second recall joins
  -- the first. Acks reach the source at once, so nothing overtakes them.
  downlink_t: record
    grant: need_t;
    recall: boolean;
    behind: boolean;
  end;

  -- from the source to the egress, where returns and requests may overtake each other and
  -- any part of the returned count may arrive first
  uplink_t: record
    request: need_t;
    returning: lease_t;
  end;

  egress_t: record
    pool: lease_t;
    lease: array [source_t] of lease_t;
    pending: array [source_t] of need_t;
    recalled: array [source_t] of boolean;
    chosen: choice_t;
    last: source_t;
    bypassed: array [source_t] of choice_t;
    sink: sink_t;
  end;

var
  space: array [source_t] of array [dest_t] of space_t;
  head: array [source_t] of head_t;
  downlink: array [source_t] of array [dest_t] of downlink_t;
  uplink: array [source_t] of array [dest_t] of uplink_t;
  egress: array [dest_t] of egress_t;

-- space at the source

function smaller(a: balance_t; b: balance_t): balance_t;
begin
  if a < b then
    return a;
  end;
  return b;
end;

function larger(a: balance_t; b: balance_t): balance_t;
begin
  if a > b then
    return a;
  end;
  return b;
end;

function free(s: source_t; d: dest_t): balance_t;
begin
  return SHARE + space[s][d].lease - space[s][d].used;
end;

-- free lease that goes back with a request
function returned(s: source_t; d: dest_t): balance_t;
begin
  return larger(0, smaller(space[s][d].lease, free(s, d)));
end;

-- The need is taken after the return. MAX_COST stands for the 72 pages of the largest
-- packet, and the pool always covers it.
function need(s: source_t; d: dest_t; c: cost_t): balance_t;
var lease: balance_t; spare: balance_t;
begin
  lease := space[s][d].lease - returned(s, d);
  spare := free(s, d) - returned(s, d);
  return smaller(MAX_COST, smaller(POOL - lease, larger(c - spare, SHARE + lease)));
end;

-- A source asks only when the head fits in its share and the whole pool beside the pages
-- it uses, which makes the need cover the head. Otherwise its lease leaves too little of
-- the pool, the grant would come short, and the head waits for its own acknowledgements.
function asks(s: source_t; d: dest_t; c: cost_t): boolean;
begin
  return !space[s][d].requesting & SHARE + POOL - space[s][d].used >= c;
end;

-- With two destinations, source 1 sends to destination 1 only. Source 0 sends packets of
-- the largest cost to destination 0, which always need lease, and of the least cost to
-- destination 1, which can leave on freed share before their grant. Each destination can
-- then hold up the other through source 0, in a state count that fits the time limit.
function sends(s: source_t; d: dest_t; c: cost_t): boolean;
begin
  return DESTS = 1 | (s = 1 & d = 1)
       | (s = 0 & d = 0 & c = MAX_COST) | (s = 0 & d = 1 & c = MIN_COST);
end;

-- messages in flight

function in_flight(s: source_t; d: dest_t): boolean;
begin
  return downlink[s][d].grant > 0 | downlink[s][d].recall
       | uplink[s][d].request > 0 | uplink[s][d].returning > 0;
end;

-- space at the destination

function wanted(d: dest_t): boolean;
begin
  return egress[d].chosen != SOURCES
       & egress[d].pool < egress[d].pending[egress[d].chosen];
end;

-- grants and returns in flight count as held
function held_pages(d: dest_t): pages_t;
var n: pages_t;
begin
  n := 0;
  for s: source_t do
    n := n + SHARE + space[s][d].lease + downlink[s][d].grant + uplink[s][d].returning;
  end;
  return n;
end;

-- every packet not yet acknowledged, which bounds what the store holds
function store_pages(d: dest_t): total_t;
var n: total_t;
begin
  n := 0;
  for s: source_t do
    n := n + space[s][d].used;
  end;
  return n;
end;

function store_packets(d: dest_t): total_t;
var n: total_t;
begin
  n := 0;
  for s: source_t do
    n := n + space[s][d].packets;
  end;
  return n;
end;

-- Only a request, a wanted acknowledgement and a recall take lease back. The flag says
-- which of them the caller is.
procedure give_back(s: source_t; d: dest_t; allowed: boolean);
var r: lease_t;
begin
  r := returned(s, d);
  if r > 0 then
    assert allowed "lease returned without a request, recall or wanted acknowledgement";
    space[s][d].lease := space[s][d].lease - r;
    uplink[s][d].returning := uplink[s][d].returning + r;
  end;
end;

procedure clear_head(s: source_t);
begin
  undefine head[s];
  head[s].valid := false;
end;

procedure note_bypass(d: dest_t; s: source_t);
begin
  for o: source_t do
    if o != s & egress[d].pending[o] > 0 & egress[d].bypassed[o] < SOURCES then
      egress[d].bypassed[o] := egress[d].bypassed[o] + 1;
    end;
  end;
  egress[d].bypassed[s] := 0;
end;

-- round robin from the source after the last one granted
procedure choose(d: dest_t);
var s: source_t;
begin
  if egress[d].chosen = SOURCES & exists o: source_t do egress[d].pending[o] > 0 end then
    s := (egress[d].last + 1) % SOURCES;
    while egress[d].pending[s] = 0 do
      s := (s + 1) % SOURCES;
    end;
    egress[d].chosen := s;
    for o: source_t do
      egress[d].recalled[o] := false;
    end;
  end;
end;

-- rule guards

function may_send(s: source_t): boolean;
begin
  return head[s].valid & free(s, head[s].dest) >= head[s].cost;
end;

function may_request(s: source_t): boolean;
begin
  return head[s].valid & free(s, head[s].dest) < head[s].cost
       & asks(s, head[s].dest, head[s].cost);
end;

function may_acknowledge(s: source_t; d: dest_t): boolean;
begin
  return egress[d].sink = RUNNING & space[s][d].packets > 0;
end;

function may_grant(d: dest_t; s: source_t): boolean;
begin
  return egress[d].chosen = s & egress[d].pool >= egress[d].pending[s];
end;

function may_recall(d: dest_t; s: source_t): boolean;
begin
  return wanted(d) & s != egress[d].chosen & egress[d].lease[s] > 0
       & !egress[d].recalled[s];
end;

startstate
begin
  for s: source_t do
    clear_head(s);
    for d: dest_t do
      for c: cost_t do
        space[s][d].live[c] := 0;
      end;
      space[s][d].packets := 0;
      space[s][d].used := 0;
      space[s][d].lease := 0;
      space[s][d].requesting := false;
      downlink[s][d].grant := 0;
      downlink[s][d].recall := false;
      downlink[s][d].behind := false;
      uplink[s][d].request := 0;
      uplink[s][d].returning := 0;
    end;
  end;
  for d: dest_t do
    egress[d].pool := POOL;
    for s: source_t do
      egress[d].lease[s] := 0;
      egress[d].pending[s] := 0;
      egress[d].recalled[s] := false;
      egress[d].bypassed[s] := 0;
    end;
    egress[d].chosen := SOURCES;
    egress[d].last := SOURCES - 1;
    egress[d].sink := RUNNING;
  end;
end;

-- admission

-- free lease goes back before the request, so the need counts only the space still held
procedure ask(s: source_t; d: dest_t; c: cost_t);
var n: need_t;
begin
  n := need(s, d, c);
  give_back(s, d, true);
  assert uplink[s][d].request = 0 "second request in flight";
  uplink[s][d].request := n;
  space[s][d].requesting := true;
end;

-- a send that leaves less free space than its cost asks ahead for the next packet
procedure send(s: source_t; d: dest_t; c: cost_t);
begin
  assert space[s][d].packets < WINDOW "more packets outstanding in one flow than its space allows";
  space[s][d].live[c] := space[s][d].live[c] + 1;
  space[s][d].packets := space[s][d].packets + 1;
  space[s][d].used := space[s][d].used + c;
  clear_head(s);
  if free(s, d) < c & asks(s, d, c) then
    ask(s, d, c);
  end;
end;

procedure decide(s: source_t; d: dest_t; c: cost_t);
begin
  if free(s, d) >= c then
    send(s, d, c);
  else
    head[s].valid := true;
    head[s].dest := d;
    head[s].cost := c;
    head[s].asked := false;
    if asks(s, d, c) then
      ask(s, d, c);
      head[s].asked := true;
    end;
  end;
end;

ruleset s: source_t; d: dest_t; c: cost_t do
  rule "head decided"
    !head[s].valid & sends(s, d, c)
  ==>
  begin
    decide(s, d, c);
  end;
end;

ruleset s: source_t do
  rule "waiting head sent"
    may_send(s)
  ==>
  begin
    send(s, head[s].dest, head[s].cost);
  end;

  rule "waiting head requests space"
    may_request(s)
  ==>
  begin
    ask(s, head[s].dest, head[s].cost);
    head[s].asked := true;
  end;
end;

ruleset s: source_t; d: dest_t do
  rule "grant arrives"
    downlink[s][d].grant > 0
  ==>
  begin
    assert space[s][d].requesting "grant without a request";
    assert space[s][d].lease + downlink[s][d].grant <= POOL "lease above the pool";
    space[s][d].lease := space[s][d].lease + downlink[s][d].grant;
    space[s][d].requesting := false;
    downlink[s][d].grant := 0;
    downlink[s][d].behind := false;
    if head[s].valid & head[s].dest = d & head[s].asked then
      assert free(s, d) >= head[s].cost "grant leaves the waiting head short";
    end;
  end;

  rule "recall arrives"
    downlink[s][d].recall & !downlink[s][d].behind
  ==>
  begin
    downlink[s][d].recall := false;
    give_back(s, d, true);
  end;

  rule "request arrives"
    uplink[s][d].request > 0
  ==>
  begin
    assert egress[d].pending[s] = 0 "second request from one source";
    egress[d].pending[s] := uplink[s][d].request;
    uplink[s][d].request := 0;
    choose(d);
  end;
end;

ruleset s: source_t; d: dest_t; r: 1..POOL do
  rule "return arrives"
    uplink[s][d].returning >= r
  ==>
  begin
    assert egress[d].lease[s] >= r "return of pages not leased";
    assert egress[d].pool + r <= POOL "pool above its size";
    egress[d].pool := egress[d].pool + r;
    egress[d].lease[s] := egress[d].lease[s] - r;
    uplink[s][d].returning := uplink[s][d].returning - r;
  end;
end;

-- egress

-- The packet leaves the store, delivered or retired, and its ack reaches the source in
-- the same step. Packets leave in any order and at any time while their sink runs.
ruleset s: source_t; d: dest_t; c: cost_t do
  rule "packet acknowledged"
    egress[d].sink = RUNNING & space[s][d].live[c] > 0
  ==>
  begin
    space[s][d].live[c] := space[s][d].live[c] - 1;
    space[s][d].packets := space[s][d].packets - 1;
    space[s][d].used := space[s][d].used - c;
    if wanted(d) then
      give_back(s, d, wanted(d));
    end;
  end;
end;

ruleset d: dest_t; s: source_t do
  rule "grant sent"
    may_grant(d, s)
  ==>
  begin
    assert downlink[s][d].grant = 0 "second grant in flight";
    downlink[s][d].grant := egress[d].pending[s];
    egress[d].pool := egress[d].pool - egress[d].pending[s];
    egress[d].lease[s] := egress[d].lease[s] + egress[d].pending[s];
    note_bypass(d, s);
    egress[d].pending[s] := 0;
    egress[d].last := s;
    egress[d].chosen := SOURCES;
    choose(d);
  end;

  rule "recall sent"
    may_recall(d, s)
  ==>
  begin
    downlink[s][d].recall := true;
    downlink[s][d].behind := downlink[s][d].grant > 0;
    egress[d].recalled[s] := true;
  end;
end;

-- one port with the stall limit off whose sink never drains again
ruleset d: dest_t do
  rule "sink stops for ever"
    forall e: dest_t do egress[e].sink = RUNNING end
  ==>
  begin
    egress[d].sink := HALTED;
  end;
end;

-- properties

function progress_possible(): boolean;
begin
  return exists s: source_t do
      may_send(s) | may_request(s)
      | exists d: dest_t do
          may_acknowledge(s, d) | in_flight(s, d) | may_grant(d, s) | may_recall(d, s)
        end
    end;
end;

-- work for a stopped sink is left out, and so is the next frame, which can always come
function work_left(): boolean;
begin
  return exists s: source_t do
    exists d: dest_t do
      in_flight(s, d)
      | (egress[d].sink = RUNNING
         & (space[s][d].packets > 0 | egress[d].pending[s] > 0
            | (head[s].valid & head[s].dest = d)))
    end
  end;
end;

invariant "space conserved at every destination"
  forall d: dest_t do
    egress[d].pool + held_pages(d) = STORE
  end;

invariant "grant unit lease matches the source"
  forall s: source_t do
    forall d: dest_t do
      egress[d].lease[s] = space[s][d].lease + downlink[s][d].grant + uplink[s][d].returning
    end
  end;

invariant "no source uses more than it holds"
  forall s: source_t do
    forall d: dest_t do
      free(s, d) >= 0
    end
  end;

invariant "store within capacity and descriptors"
  forall d: dest_t do
    store_pages(d) <= STORE & store_packets(d) <= DESCRIPTORS
  end;

invariant "a request fits the pool beside its own lease"
  forall s: source_t do
    forall d: dest_t do
      space[s][d].lease + uplink[s][d].request + egress[d].pending[s] + downlink[s][d].grant
      <= POOL
    end
  end;

invariant "a recalled source holds no free lease while the chosen request waits"
  forall d: dest_t do
    forall s: source_t do
      wanted(d) & s != egress[d].chosen & egress[d].recalled[s] & !downlink[s][d].recall
      -> space[s][d].lease = 0 | free(s, d) = 0
    end
  end;

invariant "a request is passed over by at most one grant per other source"
  forall d: dest_t do
    forall s: source_t do
      egress[d].bypassed[s] <= SOURCES - 1
    end
  end;

invariant "no deadlock"
  work_left() -> progress_possible();

liveness "the chosen request comes to fit"
  forall d: dest_t do
    egress[d].sink = HALTED | !wanted(d)
  end;

liveness "every source drains to every destination whose sink runs"
  forall s: source_t do
    forall d: dest_t do
      egress[d].sink = HALTED | (space[s][d].packets = 0 & !(head[s].valid & head[s].dest = d))
    end
  end;
