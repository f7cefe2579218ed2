Verification plan
=================

Pherkad-NoC is verified by testbenches for the primitives and the hardest
units and by a top-level testbench for both builds, all checked against one
transaction-level reference model. This document is the plan for that work.
None of it has been run yet, and results are reported separately as tests
land.

Every expected value comes from the reference model or from an independent
implementation written from the interface specification, never from the RTL.
Where the specification leaves an outcome free, the model accepts every
allowed outcome and nothing else.

Testbenches
-----------

Each testbench lives in its own directory under ``dv`` with a file list, a top
module ``tb_<bench>`` and a list of tests, one per line, each a name followed
by its plusargs. A test passes when the simulation exits with status 0 after
printing ``TEST PASSED``. On failure it prints ``TEST FAILED:`` with the
reason and calls ``$fatal``. Every test has a cycle watchdog and fixed seeds,
runs from a random initial state with assertions on, and takes less than about
a minute.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bench
     - Design under test
     - Checks
   * - ``prim``
     - SECDED encoder and decoder, dual-copy select, arbiters, FIFO, skid
       buffer, RAM wrappers
     - every single-bit error corrected and every double-bit error detected
       for each width used, arbiter fairness and grant rules, FIFO order and
       flags, read-during-write behaviour of the RAMs
   * - ``router``
     - ``phk_router``, one node of a mesh, with link drivers and credit models
       on all five ports
     - flits neither lost, duplicated nor interleaved within a VC, routes
       minimal and legal for the mode, atomic adaptive VCs, escape reuse,
       allocation tiers, SECDED repair and poison, credit conservation
   * - ``egress``
     - ``phk_egress`` driven through its link with a model of the local router
     - in-sequence delivery per flow, reserved slot promotion, oldest-first
       admission, store rate, bypass, stall and discard rules,
       acknowledgements
   * - ``admit``
     - ``phk_admit`` with an ingress driver and a modelled acknowledgement
       source
     - mode rules, sequence numbers, outstanding counts, reservation state,
       waits and acknowledgements from several nodes
   * - ``ack``
     - a mesh of ``phk_ack_router`` instances
     - every message delivered once to its destination on its XY path, with
       registered ready and round robin per output
   * - ``ingress``
     - ``phk_ingress`` with an AXI4-Stream driver and an inject monitor
     - head and body checks, error kinds, drop or error tail within the
       declared length, gap limit, flit building, birth stamp
   * - ``csr``
     - ``phk_csr`` with modelled tiles
     - register map, reset values, strobes, PSLVERR cases, PREADY on counter
       reads, error log capture with the lowest node, interrupt
   * - ``top``
     - ``phk_fabric``, built once as 4x4 and once as 8x8
     - every rule of the interface specification seen at the ports and
       registers, and the performance targets
   * - ``formal``
     - ``phk_router`` with one class, two VCs and two-flit buffers
     - no flit lost, duplicated or interleaved within a VC, by SymbiYosys

Protocol models
---------------

The admission and reorder protocol is model-checked with Murphi (rumur)
before its RTL is written. The message-level model has two or three sources,
one destination, an adaptive and an escape path, and treats a message that a
state does not expect as an error. A cycle-level model of the egress head
decision pipeline holds its tables and only the stalls and bypasses of the
design. Both check slot and page ownership, data, order and deadlock.
``make model`` runs them outside CI, and a model that runs past five minutes
is cut down, with what it leaves out stated here. Each counterexample becomes
a directed test, and what the models find goes into the interface
specification.

Reference model and scoreboard
------------------------------

The top-level testbench is class based, with a generator, a driver and a
monitor per port, one reference model and one scoreboard. The generator draws
frame headers with constrained randomization and fills payloads in
``post_randomize``. Malformed frames are made by editing a good frame (shorter,
longer, a TKEEP hole, an idle gap, a bad destination, class or length).

The model is transaction level and follows the delivery and error rules of the
interface specification. It knows, per flow, the frames accepted at the
ingress in order and, for every frame, whether it must be delivered, must be
dropped at the ingress, or may be dropped or delivered error-marked. It tracks
port enables and discard periods from the register writes and from the stall
criterion seen at the master ports. It predicts the counters, the sticky
status bits and the error log, applying the lowest-node rule and accepting the
free cases in the table of simultaneous events.

The scoreboard matches every frame seen at a master port against the head of
its flow in the model. A good frame must match beat for beat. An error-marked
frame must match source, class and position in the flow and have no more beats
than declared. A frame the model expects may be skipped only if the model
allows its drop. At the end of a test, after an idle period, every frame the
model must deliver has been delivered, and the counters read over APB equal
the model's counts.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Invariant
     - How it is checked
   * - exactly-once, in-order delivery per flow
     - scoreboard, in every top-level test
   * - credit conservation on every link
     - a monitor bound to every link interface keeps flits sent minus credits returned per VC between 0 and 16, and at 0 when idle
   * - progress within the stated bound
     - a watchdog on every undelivered packet using the progress bound of the interface specification, in every top-level test
   * - no output VC held by two packets
     - router checker assertion
   * - unreserved head carries the expected number
     - egress checker assertion
   * - stream rules at both sides
     - a checker on every port asserts that a presented beat stays stable until it is transferred and that class and source stay constant within a frame

Requirement corner cases
------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Bench
     - Setup and check
   * - ``truncated_wormhole``
     - top, 8x8
     - A frame from a corner port to the far corner loses TLAST early, then
       stops with an idle gap, while its head spans several routers. The
       packet ends with an error tail, every VC on the path is released, and
       later traffic on the same path is delivered in order.
   * - ``hotspot_class0``
     - top, 8x8
     - All 63 other sources send class 0 to one egress with classes 1 to 3
       also offered. Each low class receives at least its configured minimum
       share of the egress, and class 0 receives no more than its profile plus
       its weighted share.
   * - ``double_bit_head``
     - top, 4x4
     - A double-bit error is injected into each copy of the header and of
       the control word of a buffered head flit, one at a time. The packet
       is delivered whole, in order and unmarked, and ``HDR_REPAIRS`` counts
       each injection.
   * - ``store_full_escape``
     - top, 4x4
     - Every reservation at one destination is held by out-of-order packets
       and the in-order region is full while the missing packet travels as
       an ordered packet on the escape network. Everything is delivered in
       order within the progress bound.
   * - ``disable_in_flight``
     - top, 4x4
     - A destination is disabled with packets in flight to it and enabled
       again. Packets in flight are delivered or discarded as the
       specification allows, new frames to it are dropped at the ingress, and
       flows to it resume in order after re-enabling.
   * - ``malformed_frames``
     - top, 8x8
     - One frame in a hundred is malformed, on random ports. No good packet
       is lost or reordered, and good-packet throughput falls by no more than the share
       of the bad frames.

Review cases
------------

Each row of the design review has a covering test. The top-level tests run in
the 4x4 build unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 10 28 12 50

   * - Row
     - Test
     - Bench
     - Setup and check
   * - DR-1
     - ``reserved_meets_admit``
     - egress
     - An in-order head waiting for region space is admitted in the same
       cycle, and one cycle before and after, the write of its reserved
       successor. Both are delivered in order.
   * - DR-2
     - ``big_head_busy_port``
     - top
     - A 288-flit in-order head among many 20-flit heads at a port whose sink
       accepts 90% of cycles. It is delivered within the progress bound.
   * - DR-3
     - ``dead_sink``
     - top
     - A dead sink holds the first beat of a 288-flit packet, then 288-flit
       packets arrive from two sources and 20-flit frames from the first.
       Traffic between other ports keeps its rate after the stall limit.
   * - DR-4
     - ``ecc_inject``
     - router
     - Double-bit errors in the type copies of a body flit and an error tail
       and in each header copy of a buffered head. VCs are released exactly
       once.
   * - DR-5
     - ``one_flit_line_rate``
     - egress
     - Back-to-back one-flit packets at one per cycle, in normal operation and
       in discard, sustain one packet per cycle.
   * - DR-6
     - ``zero_load_latency``
     - top, 8x8
     - One packet at a time over every distance. Latency at most ``3*H + 8``
       and reported against ``3*H + 6``.
   * - DR-7
     - ``saturation``
     - top, 8x8
     - The throughput setup of the specification at offered load 1.0.
       Accepted throughput at least 0.40, four-class mix reported beside it.
   * - DR-8
     - ``ordered_stream_rate``
     - top
     - One source streams 2-flit and 20-flit packets to one destination. The
       delivered rate is reported against port rate.
   * - DR-9
     - router synthesis
     - syn
     - Worst path of each router stage at the slow corner.
   * - DR-10
     - ``two_ackers``
     - top
     - One source keeps open packets outstanding to two destinations that
       acknowledge in the same window. No protocol assertion fires.
   * - DR-11
     - tile synthesis
     - syn
     - Cells, flops and macros of one tile.
   * - R2-1
     - ``dropped_reserved_gap``
     - egress
     - A reserved packet is dropped by an error tail before its predecessor
       arrives. The flow continues in order after the predecessor.
   * - R2-2
     - ``region_wait_stall``, ``trickle_sink``
     - egress, top
     - A sink accepts one beat just inside every stall interval, so the
       TREADY timeout never fires. Discard starts by the region wait, and
       traffic between other ports is delayed by no more than about the stall
       limit per event.
   * - R2-3
     - ``alloc_overlap``
     - router
     - Heads arriving every cycle on several inputs compete for one free
       output VC across overlapping iterations. The ownership assertion holds
       and no credit goes negative.
   * - R2-4
     - ``stall_tlast_held``
     - egress
     - The sink stalls on a beat with TLAST and returns. No closing beat is
       sent and the packet counts as delivered.
   * - R2-5
     - ``hotspot_far_sources``
     - top, 8x8
     - Every source sends to one port. The far sources receive within 15% of
       the mean share.

Performance and reset tests
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Bench
     - Check
   * - ``fairness``
     - top, 8x8
     - every source within 15% of the mean at offered load 1.0, forced dimension order printed beside it
   * - ``reset_mid_traffic``
     - top, 4x4
     - reset under full traffic, then new traffic is delivered exactly as after power-up
   * - ``reset_first_cycle``
     - top, 4x4
     - a beat on every ingress and an APB access in the first cycle after reset are accepted
   * - ``random``
     - every bench
     - constrained random traffic with backpressure, errors and reset on several fixed seeds

Long random runs
----------------

The ``random_long`` test drives the 4x4 build with 3,400 frames per seed in
four phases. Frame lengths are drawn from four buckets by weight, so that short
frames dominate while every length from 1 to 288 flits occurs.

=================  ======
Flits              Weight
=================  ======
1 to 4             50
5 to 32            25
33 to 128          15
129 to 288         10
=================  ======

Classes and destinations are uniform, and the share of frames given to each
source varies by up to a factor of three. Between phases, with the fabric
idle, the test writes new class weights (1 to 8), ``C0_RATE``, ``C0_BURST``,
``GAP_LIMIT``, ``STALL_LIMIT`` and ``xy_only``, and disables up to two ports
for the whole phase. A third of the way into each phase the class weights
and ``xy_only`` are written again under traffic. Sinks hold TREADY low at
random for at most two cycles in a row. In the second and fourth phases half
of the sinks also stop for 50 to 500 cycles, about once in every 2,000 to
6,000 cycles. Two of the four seeds make 1% of the frames malformed, spread
over the ten fault kinds of the generator.

The progress watchdog applies the bound of the specification to every good
packet. Its drain interval ``R`` is the longest run of cycles without TREADY
at any sink plus one, which is 3 without long stalls and 503 with them. In
the seeds with malformed frames ``R`` is at least the gap limit plus 10,
because a gap fault holds a beat back for that long. ``STALL_LIMIT`` is set to
at least ``1088 * R`` in every phase, which is the condition under which the
bound holds and no draining port is put into discard. A packet in flight when
the weights change keeps the larger of its bounds under the old and the new
weights.

After each phase the traffic drains, and the counters of every node, the
status bits and the error log are compared with the model. ``ERR_LOG0`` must
hold the record of an erroring frame whose first beat was transferred at most
64 cycles after the earliest last beat of any erroring frame of the phase.
``ERR_LOG1`` must lie between the number of erroring frames and that number
plus the number of frames that may have been error-tailed, since each of those
can raise one more event at its egress.

Egress ECC injection
--------------------

The ``ecc_egress`` test flips one or two bits of one payload word as it is
written into the reorder store or a landing buffer of a random destination,
twice for each of the four combinations. The sink of the destination is held
low until the fault has been applied. For the landing buffer, three 100-flit
packets first fill the in-order region, and the target has no earlier packet
of its flow outstanding, so it is sent open and waits in its landing buffer. A fault that is not applied
within 500 cycles fails the test. The sink is then low for at most 920 cycles,
so the progress bound is applied with ``R`` of 963 and ``STALL_LIMIT`` of
``1088 * 963``. Two flips fall inside the 256 data bits, and
a single flip can hit any of the 272 bits of the coded payload.

A double-bit error must deliver the packet whole in its place in the flow with
the error flag, and count ``ECC_UNCORRECTED`` once at the destination. A
single-bit error must deliver the packet unchanged and count
``ECC_CORRECTED`` once. ``ERR_LOG0`` must name the destination and place 6
(store, VC 0) or place 5 (landing buffer, a VC of the packet's class), and
``ERR_LOG1`` must count two reports for a double-bit error and one for a
single-bit error. Every other packet is delivered unchanged.

Discard runs within a flow
--------------------------

The ``dead_flows`` test stops the sink of one port inside a frame while five
sources keep ten flows of 1 to 24 flits, and now and then 288 flits, in flight
to it. ``STALL_LIMIT`` is 1200 and the sink stays dead for four times that,
so the port has exactly one discard period. After the sink returns, every
flow to the port must show its retired packets, including the interrupted
one, as one run of consecutive packets. The port must count one stall event,
one ``TX_DISCARDS`` per retired packet and one ``TX_PACKETS`` per whole frame
seen, and the first error logged must be its ``STALL`` or ``EGRESS_DROP``
report.

Cover points
------------

* every admission mode, and a wait ending in each of the ordered and reserved
  modes
* a reserved packet promoted at its own slot write, after an append and after
  a retirement
* an in-order head held back behind an older head that does not fit
* the bypass from landing buffer to output register
* both stall criteria, a closing beat, and a held beat with TLAST
* a dropped reserved packet retired when expected
* every error kind, and each body error resolved as a drop and as an error
  tail
* each allocation tier deciding a grant, including class 0 beyond its profile
* a head granted two productive ports choosing by free credits
* a new head following a tail into an escape VC within credits
* a sequence number wrapping from 4095 to 0 within a flow
* several tiles reporting errors in one cycle
* a set and a clear of one status bit in one cycle

Coverage, formal and mutation
-----------------------------

Line and branch coverage of the RTL is collected with Verilator over the whole
test suite, with a target of 90%, and every exclusion carries a reason. The
cover points above are written as SystemVerilog cover properties and
covergroups and read from the coverage data file.

The formal bench proves, on a router with one class, two VCs and two-flit
buffers, that no flit is lost, duplicated or interleaved within a VC. Each
property is written as one expression for SymbiYosys and again as concurrent
SVA run in Verilator. A bounded proof states its depth.

Mutation testing uses 30 one-line faults on lines drawn once with ``shuf``
across the units, half in control logic, each fault picked from a fixed list
of operators. The table of old text, new text and the catching test is
committed before any run. Each mutant is applied to a copy of the design and
run against its test. A survivor gets a new test or is shown equivalent with
eqy or mcy, and at most two are waived, each with a reason.
