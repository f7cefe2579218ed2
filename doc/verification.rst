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

Formal proofs
~~~~~~~~~~~~~

The formal bench checks, on a router with one class, two VCs and two-flit
buffers, that no flit is lost, duplicated or interleaved within a VC, that
credits and routes are legal, and that the router makes progress while its
neighbours drain it. The environment, properties and assumptions are given in
Router formal proof, the notes kept with the proof under ``dv/formal``. Every property is
written as one expression for SymbiYosys and again as concurrent SVA that runs
in Verilator on the same environment with random legal stimulus
(``formal_sva`` bench). ``make formal`` runs the SymbiYosys tasks and ends with
``N passed, N failed``. Each line of its summary gives the task, its mode, its
depth and its result.

All proof tasks are bounded model checks. Unbounded proof with ``abc pdr``
was tried on the ``links`` group for 20 minutes and on the ``routes`` group
for 14 minutes, and neither converged. The other groups have not been tried,
so no property of this router is proved for all depths.

.. list-table::
   :header-rows: 1
   :widths: 16 44 10 30

   * - Task
     - Properties
     - Depth
     - Notes
   * - ``links``
     - credit returns and output credits, adaptive VC taken only when empty
     - 13
     - bounded
   * - ``framing``
     - head, body and tail order on every output VC
     - 10
     - bounded
   * - ``packets``
     - no interleaving of packets on an output VC
     - 11
     - bounded
   * - ``order``
     - watched VC leaves in order, once, with no gap
     - 12
     - bounded
   * - ``routes``
     - productive and dimension-order ports, lookahead route
     - 12
     - bounded
   * - ``progress``
     - no flit held for 6 cycles without an output during the drain, which
       catches the loss of the last flit on a VC
     - 12
     - bounded
   * - ``cover``
     - reachability of tails, escape heads, the tagged flit and parallel
       outputs
     - 10
     - cover

The depth counts the reset step. A drain that starts after step 4 cannot
reach the progress bound within depth 12, so the proof covers drains that
start with up to three cycles of traffic in the router, and simulation covers
the rest.

Mutation testing
~~~~~~~~~~~~~~~~

Mutation testing uses 30 one-line faults on lines drawn once with ``shuf``
across the units, half in control logic, each fault picked from a fixed list
of operators (``dv/mutants/draw.py``). The table ``dv/mutants/mutants.tsv``
holds the old text, the new text and the catching test of every row, as
``bench/test``. A row that names only a bench has not had its catching test
recorded yet. A survivor gets a new test or is shown equivalent with eqy, and
at most two are waived, each with a reason (``dv/mutants/waived.tsv``).

``make mutants`` runs ``dv/mutants/run.py``. For every row it copies the
repository, replaces the old text on the recorded line, or on the nearest line
that holds exactly that text when lines have moved, builds the bench with the
project's own test runner and runs the named test first, then the other tests
of the bench until one fails. Tests listed as known failures are skipped.
Rows that have an eqy configuration in ``dv/mutants/equiv`` are proved
equivalent instead of simulated. The outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Meaning
   * - killed
     - a test failed, including by the testbench's cycle watchdog
   * - survived
     - every test of the bench passed
   * - proved equivalent
     - eqy proved the mutated design equivalent to the product
   * - build error
     - the mutant does not build, so the row leaves the table
   * - line gone
     - the old text is no longer in the file, so the row leaves the table
   * - build killed by the system
     - the compiler was killed (for example out of memory) twice, so the row
       must be run again

Only a kill passes. A build error, a wall-clock time-out or a missing line
never counts as a kill. A row that leaves the table is moved to
``dv/mutants/removed.tsv`` with its reason, and ``draw.py`` then adds rows,
with new identifiers, to keep 30 rows, half in control logic. The script ends
with ``N passed, N failed``, where waived rows count as neither, and exits
nonzero when a row fails. Rows run four at a time with two compile jobs each
(``MUTANT_PARALLEL`` and ``MUTANT_JOBS``), slow benches first.

The table gives the last run of every row. The admission, register block and
ingress rows were run earlier against their whole benches, so their catching
tests are not recorded yet and the runner still searches their bench in test
order. The router and egress rows were run one at a time with one compile job
on a shared eight-core machine, which took 4,410 s for the nine router rows
and 459 s for the three egress rows. The four top-level rows have not been
run. Their bench takes about seven minutes to build on an idle machine, and on
the loaded machine one build was killed for lack of memory and another could
not finish in the time left.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 24 24

   * - Row
     - File
     - Kind
     - Outcome
     - Test
   * - M01
     - ``csr/phk_csr.sv``
     - control
     - killed (earlier run)
     - bench csr
   * - M02
     - ``egress/phk_egress_queue.sv``
     - control
     - killed
     - egress/random_seed1
   * - M03
     - ``admit/phk_admit.sv``
     - control
     - killed (earlier run)
     - bench admit
   * - M04
     - ``router/phk_switch_alloc.sv``
     - control
     - survived
     - bench router
   * - M05
     - ``top/phk_tile_stats.sv``
     - control
     - not run (build killed by the machine)
     - bench top
   * - M06
     - ``admit/phk_admit.sv``
     - control
     - killed (earlier run)
     - bench admit
   * - M07
     - ``admit/phk_admit.sv``
     - control
     - killed (earlier run)
     - bench admit
   * - M08
     - ``router/phk_switch_alloc.sv``
     - control
     - survived
     - bench router
   * - M09
     - ``router/phk_router.sv``
     - control
     - killed
     - router/ecc_single
   * - M10
     - ``csr/phk_csr.sv``
     - control
     - killed (earlier run)
     - bench csr
   * - M11
     - ``egress/phk_egress_landing.sv``
     - control
     - killed
     - egress/random_seed1
   * - M12
     - ``router/phk_router.sv``
     - control
     - killed
     - router/random_seed1
   * - M13
     - ``router/phk_output_unit.sv``
     - control
     - killed
     - router/random_seed1
   * - M14
     - ``ingress/phk_ingress_queue.sv``
     - control
     - killed (earlier run)
     - bench ingress
   * - M15
     - ``admit/phk_admit.sv``
     - control
     - killed (earlier run)
     - bench admit
   * - M16
     - ``ingress/phk_ingress.sv``
     - data
     - killed (earlier run)
     - bench ingress
   * - M17
     - ``admit/phk_admit.sv``
     - data
     - killed (earlier run)
     - bench admit
   * - M18
     - ``egress/phk_egress_output.sv``
     - data
     - killed
     - egress/error_tail_seed7
   * - M19
     - ``top/phk_node.sv``
     - data
     - not run (build stopped for time)
     - bench top
   * - M20
     - ``router/phk_switch_arb.sv``
     - data
     - proved equivalent (eqy)
     - bench router
   * - M21
     - ``admit/phk_admit.sv``
     - data
     - waived, equivalent by argument
     - bench admit
   * - M22
     - ``csr/phk_csr.sv``
     - data
     - killed (earlier run)
     - bench csr
   * - M23
     - ``router/phk_switch_arb.sv``
     - data
     - killed
     - router/tier_wrr
   * - M24
     - ``router/phk_switch_arb.sv``
     - data
     - killed
     - router/random_seed1
   * - M25
     - ``admit/phk_admit.sv``
     - data
     - waived, no test yet
     - bench admit
   * - M26
     - ``top/phk_fabric.sv``
     - data
     - not run
     - bench top
   * - M27
     - ``router/phk_input_unit.sv``
     - data
     - killed
     - router/random_seed1
   * - M28
     - ``top/phk_fabric.sv``
     - data
     - not run
     - bench top
   * - M29
     - ``csr/phk_csr.sv``
     - data
     - killed (earlier run)
     - bench csr
   * - M30
     - ``csr/phk_csr.sv``
     - data
     - killed (earlier run)
     - bench csr


M04 and M08 survive every router test. Both corrupt the outputs that the
switch allocator reports as taken by an input (``first_accepted`` and
``second_accepted``), which only steer the arbiter pointers, the weighted
round robin quotas, the class 0 bucket and the second iteration. Every flit
still leaves on the right port in order, so the scoreboards pass. M04 marks
every output as taken in the first iteration, so the second iteration never
grants. M08 updates the arbiters of the outputs that the second iteration did
not grant. A router test that measures the matching is needed: one input
holds packets for east and north on two VCs while a second input holds
packets for east, all receivers return credits at once, and both east and
north must send a flit in nearly every cycle of the steady state. A second
case loads class 0 under its rate limit with grants that come from the second
iteration and checks its share against the profile. Until such tests land,
both rows fail ``make mutants``.
