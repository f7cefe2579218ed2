Ordering protocol models
========================

The held-space protocol was model-checked in Murphi before its RTL was written.
Every packet enters the mesh only into store space that its source already
holds at the destination, so two questions are checked apart. The message
model (``model/space_msg.m``) covers how space moves between sources and the
pool of a destination through acknowledgements, grants, requests and returns.
The order model (``model/space_order.m``) covers the reorder store of one
egress, with expected numbers, waiting packets, ready queues and discard,
under any movement of space that the message model allows. Both models run
with every packet free to overtake every other packet of its flow.

``make model`` runs ``model/run.sh``, which installs rumur if it is missing,
generates each verifier with two threads, compiles it with ``cc -O2 -mcx16``
and stops any run after fifteen minutes. It runs the models at the sizes
below, then a set of broken copies that must each fail with a named message,
and prints one line per run and a closing tally. A broken copy that
passes, a model that fails and a run that times out are all counted as
failures.

Message model
-------------

Each source holds one head at a time, as the admission unit does. A head is
decided when it is presented and is sent when the free space of its source at
its destination (share plus lease less used) covers its cost. Otherwise it
waits and is sent as soon as its space is free, which can happen before any
grant arrives. A source asks for space when no request of it to that
destination is outstanding, in the decision of a head that does not fit, and
after a send that leaves less free space than the cost just sent, so that a
stream asks ahead of its next packet. With the request it first returns its
free lease, ``min(lease, free)``, and then asks for
``min(MAX_COST, POOL - lease, max(cost - free, SHARE + lease))``, counted
after the return. ``MAX_COST`` stands for the largest packet of 72 pages, and
the pool of the model covers it as the pool of both builds does. A source
asks only when ``SHARE + POOL - used`` covers the cost. Below that its lease
leaves too little of the pool for the grant to cover the head, and the head
waits for the source's own acknowledgements instead.

A grant raises the lease and ends the request. Lease goes back only with a
request, after an acknowledgement that carries ``wanted``, and when a recall
arrives, each time ``min(lease, free)``. Otherwise a source keeps its lease
while it is idle.

Each destination has a pool, a record of the lease of every source, and one
pending request per source. The grant unit chooses the next pending request
by round robin from the source after the last one granted, holds it until the
pool covers its need, and then grants it. While the chosen request does not
fit, every acknowledgement carries ``wanted``, and the grant unit sends one
recall to every other source whose recorded lease is above 0, at most once
per source per chosen request.

.. list-table::
   :header-rows: 1

   * - Part
     - Modelled as
   * - Packets
     - counted per source and destination by cost, from the send until the
       acknowledgement arrives. A packet leaves in any order and at any time
       while its sink runs, delivered or retired, and its acknowledgement
       reaches the source in the same step, with ``wanted`` taken then
   * - Egress messages
     - one grant and one recall in flight per source and destination. A
       recall sent while a grant is in flight to the same source arrives
       after the grant, and a second recall sent before the first arrives
       joins it. Every other pair of messages may arrive in either order
   * - Source messages
     - one request and a count of returned pages in flight per source and
       destination. Any part of the returned count may arrive first, and
       returns and requests may overtake each other
   * - Sink
     - runs, or stops for ever with the stall limit off. At most one sink
       stops for ever in a run
   * - Space
     - share of 2 pages per source at every destination, which is also the
       own share, so every source is modelled alike. The pool is the rest of
       the store, and the pool always covers the largest cost

Each message enters its path in a step of its own, which covers every
choice of the egress message port between acknowledgements and grant unit
messages. The mesh keeps the order of the messages from one node to another,
and the protocol needs exactly one part of that order: a recall must not
overtake an earlier grant or acknowledgement to the same source. The model
keeps acknowledgements ahead of later recalls by delivering them at once, and
keeps a recall behind a grant sent before it. Every property below holds with
every other pair of messages free to overtake each other.

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - The pool of a destination plus the space held by every source at it,
       counting grants and returns in flight, equals the store
     - invariant
   * - The lease recorded by the grant unit equals the lease of the source
       plus its grant and returns in flight
     - invariant
   * - No source uses more than it holds
     - invariant
   * - The pages of unacknowledged packets at a destination fit the store,
       and their number fits the descriptors
     - invariant
   * - The lease of a source plus its request or grant in flight never
       exceeds the pool, so a chosen request needs no page of its own source
     - invariant
   * - While the chosen request does not fit, a source that its recall has
       reached holds no free lease at that destination (its lease or its
       free space is 0)
     - invariant
   * - A pending request is passed over by at most one grant per other
       source
     - invariant on a count kept per request
   * - A grant makes the head that asked for it fit (free space plus the
       grant covers the cost)
     - assertion at the grant
   * - Lease goes back only with a request, on a wanted acknowledgement or on
       a recall, so an idle source keeps its lease
     - assertion at every return
   * - No message that its state does not expect: a grant without a
       request, a lease above the pool, a second request or grant in flight,
       a return of pages not leased, a pool above its size, more packets of
       one flow than its space allows
     - assertions
   * - Every state with work left for a running sink has a rule enabled.
       Work includes a pending request, so a chosen request that can never
       fit is a deadlock
     - invariant
   * - From every state, the chosen request of every running destination
       can come to fit
     - liveness
   * - From every state, every source can drain to every destination whose
       sink has not stopped for ever (no packet unacknowledged, no head
       waiting)
     - liveness

The deadlock check of rumur is off for these models. A sink that stops for
ever leaves work that can never finish, and such states are legal, so the
invariant and the liveness properties above take its place. They count only
the work of running sinks, and the next frame, which can always come, is not
work. The recall invariant, together with the bound on a request beside its
own lease, is the progress argument of the grant unit. Once the recall
has reached a source, its lease at that destination only shrinks until the
chosen request is granted.

Order model
-----------

Three sources send packets of two classes to one egress. The classes of a
source share its space. Space moves between the pool and a source in any
amount at any time, and only free lease goes back, which covers every
behaviour of the message model at one destination. A source sends a head
whenever its free space covers the cost.

Any packet in the mesh may land next. A head with the expected number of its
flow is appended to the ready queue of its class. A head ahead of it is taken
into its pages and waits. A waiting packet that becomes expected is appended
in a step of its own. In discard, a head with the expected number is retired
at its decision without pages, and a waiting packet that becomes expected is
retired. The reader may take the head of any ready queue, which covers every
choice of the egress tiers. When the stall limit is reached, every packet in
the ready queues is retired, and discard can end at any time after that.
Every packet that leaves returns its pages to its source at once.

Sequence numbers count from the oldest packet of the flow that has not been
delivered or retired, and move down by one each time that packet leaves. The
egress compares 12-bit numbers modulo 4096 in a window of 2048, which gives the
same result as long as fewer than 2048 packets of a flow are live. A flow can
hold at most its space divided by the least cost, which the model checks as
an assertion, so wrap needs no states of its own.

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - Every packet that is delivered or retired is the oldest live packet of
       its flow, so packets leave in order and exactly once
     - assertion
   * - No head lands behind the expected number of its flow
     - assertion
   * - The store and the descriptors are never exceeded when a head is taken
     - assertions and invariant
   * - The ready queues are empty in discard
     - invariant
   * - Each ready queue holds appended packets of its flows in number order
     - invariant
   * - Every state with work left has a rule enabled, and from every state
       every packet sent can be delivered or retired
     - invariant and liveness

Sizes and results
-----------------

The figures come from ``make model``, run with the verifiers held to two
threads on a machine shared with other jobs, so the times are upper figures.

.. list-table::
   :header-rows: 1

   * - Run
     - Sources
     - Destinations
     - Pool
     - Store
     - Costs
     - Descriptors
     - States
     - Time
   * - ``space_msg``
     - 2
     - 1
     - 4
     - 8
     - 2 to 4
     - 4
     - 8,279,304
     - 260 s
   * - ``space_msg_three``
     - 3
     - 1
     - 2
     - 8
     - 2
     - 4
     - 4,578,036
     - 197 s
   * - ``space_msg_two``
     - 2
     - 2
     - 3
     - 7
     - 2 and 3
     - 3
     - 2,133,270
     - 146 s
   * - ``space_order``
     - 3, two classes
     - 1
     - 4
     - 10
     - 2 to 4
     - 5
     - 282,675
     - 33 s

The two smaller message runs change only the constants of ``space_msg.m``.
In ``space_msg_two``, source 1 sends to destination 1 only, and source 0
sends packets of cost 3 to destination 0, which always need lease, and packets
of cost 2 to destination 1, which can leave on freed share before their grant.
This is the least traffic in which each destination can hold up the other
through source 0, and the full pattern does not finish within the time limit.
Requests collide at the pool in every run.

``space_quota`` (3 classes, weights 0 to 2 written at any time, needs 1 to 3)
passes with 1,290,816 states in 7 s.

``order_pipe.m`` is the cycle-level model of the head decision stage of the
earlier protocol, with reserved slots and the in-order region. It no longer
describes the design and is run only until a pipeline model of the new egress
replaces it. It passes with 144,884 states in 15 s.

The whole of ``make model`` took 13 minutes 13 seconds, most of it in the
three message runs and in compiling the verifiers.

Left out
--------

* More than one class in the message model, and the weighted round robin of
  the grant unit over classes, which ``model/space_quota.m`` checks on its
  own. The order model has two classes.
* Flow reset. With the fence and ``DRAINED`` read as 1, no packet of the
  flow is live when the reset takes effect, so the reset only renumbers the
  flow, which relative numbering already does. A reset without the fence has
  no specified outcome.
* Flit timing, landing buffers, one head per cycle, the one-flit bypass,
  error tails, port disable and the closing beat. Delivery is one step.
* The time between a packet leaving the store and its acknowledgement
  reaching the source, and with it a ``wanted`` flag that is stale on
  arrival. That time only keeps pages used at the source longer, which the
  model covers by letting a packet stay in the store as long as it likes. A
  stale flag only adds or leaves out a return that the rules also make or
  leave out in some other order of the same events.
* Events in one cycle. Every rule is one step, and two events of one cycle
  take effect in either order, the second seeing the change of the first.
  Events that both act on the state before the cycle are not modelled.
* Unexpected acknowledgements. Without faults and without a reset that skips
  the fence, an acknowledgement always names a packet that is outstanding.
* Rates. The liveness properties ask only that a good state can be reached,
  so a source that is starved while others run is not found by them. The
  recall invariant and the bound on a request beside its own lease stand in
  for that argument.

Decisions
---------

These rules are not given, or are open to more than one reading, in the
revised rules. The models use them, and each one that a broken copy covers
is needed.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - A source asks only when ``SHARE + POOL - used`` covers the cost of the
       head. Below that neither a return nor a request is made, and the head
       waits for the source's own acknowledgements. The rule as written asks
       whenever the need is above 0
     - a request whose need is cut to ``POOL - lease`` leaves the head short
       when the grant arrives (``T-2``)
   * - A source has at most one request outstanding per destination, not per
       source, also for a request made ahead. A head whose destination
       already has a request outstanding waits without a second request, and
       when the grant arrives it is decided again and asks anew if it is
       still short
     - with one request per source, a request to a sink that has stopped for
       ever blocks every later request of that source (``T-1``). A second
       request ahead meets the single pending request of the grant unit
       (``T-7``)
   * - The need of a request is counted after the return made with it
     - a need taken before the return leaves the head short when the grant
       arrives (``T-3``)
   * - A recall is delivered after a grant sent before it to the same source
     - a recall that overtakes the grant leaves the granted pages free at a
       recalled source, which nothing returns (``T-6``)
   * - A grant that arrives after its head has left raises the lease, which
       stays with the source until a recall or a wanted acknowledgement
     - checked by the recall invariant and the liveness properties
   * - The grant unit chooses as soon as a request is pending and none is
       chosen, and clears every recalled flag when it chooses
     - the choice is held, so its timing changes nothing else
   * - ``wanted`` is taken when the acknowledgement is sent
     - acknowledgements reach the source at once in the model
   * - With the hold, a request is passed over by at most one grant per other
       source
     - a bound that a testbench can check

Counterexamples
---------------

Every case below was found by a model and becomes a directed test. The
broken copies that ``make model`` runs each leave out one rule and fail on
these cases.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - What went wrong without the rule
   * - ``T-1`` one request per destination (``space_msg_two``,
       ``broken_one_request_per_source``)
     - source A sends a short packet to port D1, which fills its share, then
       a second short one, which requests. The first is delivered and the
       second leaves on the freed share before its grant. Source B is granted
       most of the pool of D1 and sends, and the sink of D1 stops with
       ``STALL_LIMIT`` 0. A then presents a frame to port D0 that costs more
       than its share
     - A cannot request at D0 while its request to D1 is outstanding, and
       that request is never granted, so A holds the frame to D0 for ever
       although D0 drains. With the rule, A requests at D0 and sends
   * - ``T-2`` ask only when the pool can cover the head
       (``broken_ask_beyond_pool``)
     - a source sends two packets of 2 pages, asking ahead after each, and
       holds the whole pool of 4 with 4 pages used. It then presents a frame
       of cost 3
     - the source returns its 2 free pages, asks for ``POOL - lease`` = 2
       and holds 2 free pages when the grant arrives. With the rule it keeps
       its lease, makes no request and sends when a packet is acknowledged
   * - ``T-3`` need after the return (``broken_need_before_return``)
     - a source holds a lease of 2 pages with one 2-page packet outstanding,
       so 2 pages are free, and presents a frame of cost 3
     - with the need taken before the return the source asks for 2 pages,
       returns its 2 free pages and has 2 free pages when the grant arrives.
       With the rule it returns 2 pages and asks for 3
   * - ``T-4`` return at the request (``broken_no_return_at_request``)
     - the same source presents the frame of cost 3 while the chosen request
       of another source does not fit
     - the source asks for 2 pages without returning, the recall then takes
       its 2 free pages back, and the grant of 2 leaves the head short
   * - ``T-5`` recall (``broken_no_recall``)
     - source A streams 2-page packets, asking ahead, until it holds the
       whole pool, and then goes idle with every packet acknowledged. Source
       B presents a frame of cost 3
     - the request of B is chosen and never fits, because A keeps its free
       lease and receives no acknowledgement. With the rule A is recalled
   * - ``T-6`` recall behind the grant
       (``broken_recall_overtakes_grant``)
     - a grant to source A is in flight when another request is chosen, and
       the recall to A, whose recorded lease counts the grant, overtakes it
     - A returns nothing, then the grant raises its free lease, and A is not
       recalled again for that choice, so the chosen request waits for ever
   * - ``T-7`` one request ahead at a time
       (``broken_second_request_ahead``)
     - a source sends two packets in a row that each leave less free space
       than their cost
     - the second send asks again while the first request is in flight
   * - ``T-8`` no give-back at every acknowledgement and no idle return
       (``broken_give_back_at_ack``, ``broken_idle_return``)
     - the earlier rules, which returned free lease at every acknowledgement
       while a request was outstanding and after an idle period
     - lease goes back with no request, recall or wanted acknowledgement, so
       a stream never grows beyond one head's need and an idle source loses
       its lease
   * - ``T-9`` hold the chosen request (``broken_no_hold``)
     - source A requests all 4 pages of the pool, and source B then
       requests 1 page and, after its grant, 2 pages
     - B is granted first and again while A waits, and this can go on for
       ever. With the rule, A is chosen first and granted at once
   * - ``T-10`` send only on free space (``broken_send_short``)
     - heads are sent when the free space is one page short of the cost
     - the store holds 9 pages of 8
   * - ``T-11`` least cost of 2 pages (``broken_least_cost_one``)
     - packets of one page are allowed, with the descriptors still half the
       pages
     - one destination holds 5 packets with 4 descriptors
   * - ``T-12`` discard retires the ready queue (``broken_discard_keeps_queue``)
     - packets ``n`` and ``n+1`` of one flow, ``n`` in the ready queue when
       the port enters discard, ``n+1`` landing in discard
     - ``n+1`` is retired at its decision while ``n`` is still queued, out of
       order
   * - ``T-13`` retire a packet that becomes expected in discard
       (``broken_append_in_discard``)
     - ``n+1`` waits in its pages when ``n`` is retired at discard entry,
       and ``n+2`` lands in discard
     - ``n+1`` is appended in discard and ``n+2`` is retired ahead of it

One counterexample came from the order model itself and was fixed there. A
packet that left the ready queue was renumbered with the rest of its flow
before it was removed, so its number went below zero.
