Ordering protocol models
========================

The admission and reorder protocol was model-checked in Murphi before its RTL
was written. Two models are kept in ``model/``. The message-level model
(``order_msg.m``) covers admission modes, acknowledgements, reservations and
the reorder store of one destination. The cycle-level model
(``order_pipe.m``) covers the egress head-decision stage with its tables,
forwarding and write-back. ``make model`` runs both through ``model/run.sh``,
which installs rumur if it is missing, compiles the generated C with
``cc -O2 -mcx16`` and fails on any error, deadlock or run longer than five
minutes. The rules being checked are those of the interface specification,
section End-to-end ordering.

Both models use the same record of every packet sent. Each sequence number of
a flow is free, live or done, and the oldest live number is kept. A packet
that is delivered, or dropped from the ready queue, must be live and must be
the oldest live packet of its flow. A head retired at its decision in discard
may be retired while older packets are still in the ready queue, because it
is retired only when its number is expected. Exactly-once delivery, order and
the absence of gaps are checked in this way.

Message-level model
-------------------

Two sources send to one destination in one class. Every step of a packet is
one rule, so every interleaving of sends, arrivals, head decisions, sink
transfers and acknowledgements is explored.

.. list-table::
   :header-rows: 1

   * - Part
     - Modelled as
   * - Ingress
     - a source presents one frame at a time, of length 1 or 2 units
   * - Admission
     - next number modulo 4, counts of outstanding packets by mode, the
       reservation, the waited flag and the count limit, with the rules in
       order. Whether the flow is idle is chosen freely at every send, so an
       open packet can be replaced by an ordered one at any time
   * - Adaptive path
     - an unordered set of two packets in flight (open and reserved packets)
   * - Escape path
     - one packet per source, feeding the escape landing VC in order
   * - Landing buffers
     - the adaptive VC holds one packet (atomic allocation), the escape VC a
       queue of two. Open and reserved packets may land on either
   * - Store
     - an in-order region of 2 units, 2 descriptors, one slot per source, a
       ready queue of 4
   * - Oldest first
     - the age order of the two landing fronts is chosen freely when both hold
       waiting in-order heads, and only the oldest may be taken
   * - Sink
     - takes the head of the ready queue, or stalls for ever
   * - Discard
     - may start whenever the ready queue is not empty or an in-order head
       does not fit, and may end whenever the ready queue is empty. In discard
       the interrupted packet, the ready queue and every head carrying the
       expected number are retired. A reserved head that is not expected is
       written to its slot as outside discard, and a slot that becomes
       expected in discard is appended marked for dropping
   * - Error tails
     - any reserved packet may carry one, and its slot is then appended marked
       for dropping when it becomes expected
   * - Acknowledgements
     - a separate channel per source holding counts of sequenced (by mode),
       release and combined messages, delivered in any order

The sources offer a budget of frames per round (three for one source and two
for the other) and the budget is refilled only when the whole system has
drained. Numbers therefore wrap across rounds, and the state space stays
finite without limiting the traffic inside a round. A source also waits while
its next number is still live in the packet record. This bounds the record
only, because the design compares numbers of packets that have not been
sequenced, which the count limit keeps at two.

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - A message that its state does not expect (acknowledgement with nothing
       outstanding, release without a reservation, reserved head finding its
       slot in use, unreserved head out of order, overflow of a bounded
       structure)
     - assertion
   * - Exactly-once delivery or retirement, order per flow, no gap
     - assertion on the packet record
   * - The packets of a flow retired in one discard period are consecutive
       (a retirement after a delivery that followed a retirement of the same
       period fails)
     - assertion on a run flag per flow, cleared at discard entry and when a
       new round starts
   * - Every packet in flight is ahead of the expected number and no more than
       the count limit are unsequenced, so numbers cannot alias
     - invariant
   * - Region pages are conserved
     - invariant
   * - From every state the expected packet of every flow can be sequenced
     - liveness (every state reaches one where it is)
   * - From every state the system can drain completely
     - liveness
   * - No state without a way forward
     - deadlock detection

Left out: more than one class or destination, flit timing and credits
(capacities only), page granularity, the stall timer (discard starts by
choice), the closing beat, disabled ports, and packets that are not reserved
carrying error tails. An in-order packet is appended when it is taken, and its
drop at the output consumes its number like a delivery, so an error tail on it
changes nothing that the model checks.

Cycle-level model
-----------------

One rule is one clock edge, split into an egress step and an arrival step.
The egress step takes at most one head into the decision stage, applies a late
error tail, lets the sink take the head of the ready queue, and writes the
previous decision into the tables. The arrival step lands new heads at the end
of the cycle.

.. list-table::
   :header-rows: 1

   * - Part
     - Modelled as
   * - Tables
     - expected number and slot per source in flops, written one cycle after
       the decision from a write-back register, read through forwarding from
       that register
   * - Decision
     - reads the forwarded tables, appends an in-order head or writes a
       reserved head into its slot, then checks the slot against the new
       expected number and appends or retires it
   * - Region and descriptors
     - counters updated in the cycle of the decision, read before the frees of
       the same cycle
   * - Ready queue
     - entries appended in a cycle are visible to the output from the next
       cycle
   * - Late error tail
     - marks a held slot dropped through a separate flag. When the decision of
       the same cycle promotes that slot, the mark is ignored because the tail
       stored with the packet carries the error flag to the output
   * - Arrivals
     - at most one head per landing VC per cycle, adaptive VC of one packet,
       escape VC queue of two, modes chosen by the admission rules as seen
       with immediate acknowledgements

Sources that see the decision of the same cycle are bolder than real ones,
which only adds behaviour. Each source offers two packets per round. The
properties are those of the message-level model, plus the invariant that no
held slot (as read through forwarding) ever holds the expected number of its
source, which is the stranded-packet condition of design review finding DR-1.

Left out: discard and port disable, the bypass from landing buffer to output
register, flit timing, and more than two landing VCs. A slot write in the
cycles around the exit from discard is therefore checked only by the egress
test ``slot_at_exit``.

Results
-------

Both models pass. The figures below come from ``make model``, run with the
verifier held to two cores of a machine shared with other jobs, so the times
are upper figures.

==============  ===============  ============  ==========
Model           States           Rules fired   Time
==============  ===============  ============  ==========
``order_msg``   3,632,692        22,581,360    277 s
``order_pipe``  144,884          500,832       20 s
==============  ===============  ============  ==========

A copy of the message-level model with the earlier discard rule was run to
confirm that the discard property can fail. In that copy a reserved head that
lands in discard ahead of its predecessor is kept in its slot and retired
whenever its number becomes expected. It fails the consecutive assertion
after 229,843 states in the order of design review row T-1. The packet in the
ready queue at entry is retired, the predecessor arrives after the exit and is
delivered, and the reserved packet is then retired.

A larger cycle-level configuration, with three packets per round for one
source, was also run once and found no error in 1,002,436 states and 196 s.
It is not the default because it comes too close to the five-minute limit on
a loaded machine.

Two deliberately broken copies of the cycle-level model were run to confirm
that it can see the faults it is meant to catch. Without forwarding of the
expected number, two back-to-back in-order heads of one source fail the
in-order assertion. Without the slot check after a slot write, a reserved head
that is already expected stays in its slot and the DR-1 invariant fails
within three cycles.

Findings
--------

.. list-table::
   :header-rows: 1

   * - Case found
     - Resolution
     - Covered by
   * - Ordered packets keep being sent while acknowledgements lag, so the
       number of outstanding packets of a flow is bounded only by the
       acknowledgement latency, and a fixed-width count can wrap
     - a head waits while the ordered count of its flow is at its maximum
       (255). At most 256 packets of a flow are then outstanding, well below
       the 4096 numbers
     - ``order_msg``, ``tb_admit`` test ``ordered_limit``
   * - A release can reach the source before the sequenced acknowledgement of
       the same reserved packet when the acknowledgement path reorders
     - the reservation and the count of reserved packets are kept apart, so
       either order is handled. The acknowledgement mesh keeps the order of
       one egress and one source anyway, because its routes are fixed and its
       buffers are queues
     - ``order_msg``
   * - A reserved packet promoted in one cycle and taken by the output in the
       next releases its slot while the promotion is still in the write-back
       register. The late write marks the slot busy for ever and the next
       reserved packet of that source finds it in use
     - a release from the output cancels a pending write-back of the same
       slot, and the write-back writes only the fields its decision changed
     - ``order_pipe``, egress test below
   * - An in-order head of a source decided in the cycle in which the reserved
       packet of the same source leaves the output would write back the old
       slot state over the release
     - as above, the write-back carries the slot only when the decision
       changed it
     - ``order_pipe``, egress test below

Two counterexamples came from the models themselves and were fixed there: a
bound on the acknowledgement channel that was too small, and an invariant that
wrongly assumed the sequenced acknowledgement always arrives before the
release.

Decisions
---------

.. list-table::
   :header-rows: 1

   * - Decision
     - Reason
   * - The acknowledgement channel delivers messages in any order
     - it covers every timing of the acknowledgement mesh, which is stricter
   * - The age order of two waiting in-order heads is chosen freely
     - it covers arrival order at the egress and any other tie rule
   * - Sources in the cycle-level model see acknowledgements at once
     - earlier knowledge only allows more sends, so real sources are covered
   * - Budgets per round, refilled when everything has drained
     - numbers still wrap, and the run ends in minutes
   * - Only reserved packets carry error tails
     - an in-order packet is already sequenced when its tail arrives, so its
       drop consumes its number like a delivery
   * - Ready queue entries are visible to the output one cycle after the
       append
     - the queue is written at the clock edge that ends the decision
   * - The write-back register carries the slot only when the decision
       changed it, and an output release cancels a pending slot write
     - found by the cycle-level model, see Findings

Directed tests
--------------

Each design counterexample becomes a directed test.

.. list-table::
   :header-rows: 1

   * - Test
     - Setup
     - Expected result
   * - Ordered count limit (admission)
     - one flow of one-flit packets whose sequenced acknowledgements are held
       back for about 2000 cycles
     - after 255 ordered packets are outstanding the head waits (TREADY low,
       ``ADMIT_WAITS`` counted) and leaves once an acknowledgement arrives
   * - Promotion then immediate output (egress)
     - ready queue empty and output idle, source S has reserved packet ``n+1``
       in its slot, packet ``n`` of S arrives and is appended, so ``n+1`` is
       promoted and starts its output in the next cycle. S then sends reserved
       packet ``n+2``
     - ``n+2`` is written into the free slot, no protocol error, S receives
       every release
   * - Output release beside a decision (egress)
     - the reserved packet of S finishes its output in the same cycle as an
       in-order head of S is decided
     - the slot of S is empty afterwards and the next reserved packet of S is
       admitted
   * - Predecessor and successor meet (egress, DR-1)
     - in-order packet ``n`` waits for region space while reserved packet
       ``n+1`` lands, with ``n`` taken in the same cycle as ``n+1`` and, in a
       second run, one cycle before and one cycle after
     - ``n`` then ``n+1`` are delivered in order in every case
   * - Slot packet and discard (egress ``slot_in_discard``,
       ``slot_at_discard`` and their ``_retired`` runs, design review T-1)
     - reserved packet ``n+1`` is written to its slot during discard, or is
       already there at entry, and open packet ``n`` arrives during discard
       or after the port has left it. Entry is by port disable and by a
       stalled sink in turn
     - both delivered in order when ``n`` arrives after the exit, both
       retired when it arrives in discard. ``n`` receives a sequenced
       acknowledgement and ``n+1`` a sequenced one and then a release in
       both cases, and ``TX_PACKETS`` and ``TX_DISCARDS`` rise by the pair
   * - Slot write at the exit (egress ``slot_at_exit``)
     - the slot write of ``n+1`` falls one cycle before, in and one cycle
       after the first cycle out of discard, and ``n`` arrives later
     - both delivered in order
