Design review
=============

The architecture plan was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
recomputed its budgets, and every fault they could show is listed below with
its failing case. Rows DR-1 to DR-11 come from the first review. Rows R2-1 to
R2-5 come from a second review of the corrected plan. Rows R3-1 to R3-6 come
from a third review, of the change that replaced the 16-bit birth time of R2-5
with a 9-bit birth epoch and a link age level and moved the side fields of
buffered flits into a side RAM. Epoch wrap and saturation, the levels of far
sources and of the local link, double-bit errors in the side RAM word and in
the unprotected fields, and reset in mid-traffic were also worked through and
showed no fault. Every fix is part of the design described in the interface
specification and the design description, except that of R3-5, which changes
the verification plan. Rows R4-1 and R4-2 come from a review of a later change that lets
a head follow the previous tail into the adaptive VC of the local link. That
review worked deadlock of the escape network, in-order delivery in the three
modes, credits and input VC state with two packets in one local VC, error
tails, disabled ports and the reference model through the change, and found
no fault in the specified design. Both rows are faults of the unit-level
checks, and both are now fixed.
Rows R5-1 to R5-5 come from a review of the change that chooses waiting
in-order heads at the egress by the class tiers. That review also worked
in-order delivery per flow, the reserved selection and its forwarded expected
number with heads decided in the new order, the order of a head sent past the
store in its arrival cycle, a held class whose landing VCs stay busy with a slowly written
or reserved packet, a 288-flit head behind a stream of short packets of a
favoured class, classes of weight 0, discard entry and exit and disabled ports,
and found no fault there. In a generic Yosys mapping of the 8x8 decision module
the longest path grows from 78 to 81 two-input gate levels, and the change adds
under 100 flops. The fixes of rows R5-1 to R5-5 are applied. With them
``make synth BLOCK=egress`` gives 71,053 cells and 8,486 ``DFFHQx4`` flops with
+259 ps of worst setup slack, against 71,498 cells, the same flops and +309 ps
for the RTL before R5-1. The class 0 wait is kept out of the class pick, because
a first version that fed it into the profile tier left +228 ps.

Rows R6-1 to R6-4 come from a review of the change that counts age in 16-cycle
epochs and adds ``AGE_HOP`` epochs to the birth epoch at every router output.
That review worked the hot spot of R2-5 with 288-flit packets, the lead of a
charged birth over the clock, the progress bound, a local head against through
traffic, the class tiers and the timing of the new arithmetic. On the longest
path of the 8x8 build a head waits at the input of its last router with 14
charges (28 epochs), and at 3 cycles a hop it needs at least 42 cycles to get
there, so its birth leads the clock by at most 26 epochs. The ejection link carries 30
charges, but the egress reads neither birth nor level. Both leads fall well
inside the 64-epoch band that reads as level 0. The charge on the birth and the
charge taken off the clock for the link level agree modulo 512, so they stay
consistent across the 8,192-cycle wrap, and the router bench compares every
link birth and level with that rule. A local head outranks a through head from
``h`` hops away unless the through head was born more than ``32*h`` cycles
earlier, and the two tie once both are at level 255. The class 0 and weighted
tiers never read the level, and ``tier_c0``, ``tier_c0_cross``, ``tier_wrr``
and ``tier_wrr_local`` pass. The birth adder of the output unit lies on the
flit path into the link register, unlike the level arithmetic, but it is a
9-bit increment beside the deeper level subtraction, and stage 3 had 886 ps of
slack. The zero band adds a three-input AND and a mux to the level, which the
input unit registers a cycle ahead. The fixes of R6-1 to R6-4 are applied.
The band is now the top 32 of 4,096 epochs, which still holds the lead of at
most 26 epochs at a router input, and the two charges agree modulo 4,096
across the 65,536-cycle wrap. Router tests ``tier_age_long_wait`` and ``tier_age_hot_spot`` pass, and
on the RTL before the fixes ``tier_age_hot_spot`` sends the younger head first
in both of its rounds. With the fixes ``make synth BLOCK=router`` gives 104,495
cells and 6,942 flops with +186 ps of worst setup slack at WC, against 101,662
cells, 6,897 flops and +138 ps before them.

Row T-1 does not come from a review. It was found by tracing a failure of
``top/dead_flows`` on a router with shared input buffers, which holds a long open
packet in the mesh long enough for the reserved packet behind it to overtake it.

Rows T-2 to T-9 come from a review of the change that fixes row T-1, in which a
reserved packet that is not yet expected is written to its slot also in discard
and its fate is decided when its number becomes expected. The review worked
from the statement of work, the interface specification and the design
description, read the egress and top-level testbenches only for what their
discard checks do, and did not read the RTL. It ran ``slot_at_discard`` and
``slot_at_discard_mesh8`` on the egress before the change, where both pass. On
the egress with the change it ran the eight tests named in row T-1 and
``head_wait_discard``, ``dropped_reserved`` and ``line_rate_discard``, and all
eleven pass. It also ran probes of rows T-2, T-3, T-4, T-6 and T-9 in a copy of
the egress bench with the change, which are not committed. It worked these
cases by hand: T-1 itself, a slot packet at entry whose predecessor arrives
after exit or in discard, a reserved packet landing in discard in the exit
cycle, a slot packet still being written at exit, a reserved packet with an
error tail landing in discard, a port disabled and enabled again while slots
hold packets, a slot packet spanning two discard periods, a slot packet
promoted and then interrupted, a slot promotion in the entry cycle, reset
during discard, whether a slot write can hold the port in discard, and the
class quotas charged for slot packets written in discard. Where no row names a
case, the new text gives one outcome, or two that both keep the reference
model's rules and counters, and the store argument holds once step 6 is
corrected (T-7). A source never runs out of its reservation because of a
retired predecessor. The predecessor of a slot packet is always an in-order
packet, because a source holds one reservation per destination, so it always
reaches the egress, and its retirement, like its append, is followed by a slot
check that appends the slot packet and leads to its release.

Rows R7-1 to R7-6 come from a review of the change that answers rows R6-1 to
R6-4. The change widens the birth epoch to 12 bits and the level to 11 bits,
keeps the age of each VC front as an epoch count that stops at 2047, compares
each pair of levels once in the switch allocator and restates the progress
bound. The review worked from the statement of work, the interface
specification and the design description, and read the age arithmetic of the
ingress, the admission unit, the output unit, the input unit and its checker
and the switch allocator. It worked the hot spot of R6-1 with one class, with
four classes at the reset values and with ``C0_RATE`` 192, the lead of a
charged birth over the clock, the wrap of the tile counter, a front held at
level 2047 against a newer head, the restated bound on the cases of R6-3 and
R6-4, and whether a testbench can check the bound at the ports. A birth leads
the clock by at most 28 epochs at a router input even with no travel time (26
at 3 cycles a hop) and by at most 30 on an ejection link, so the 32-epoch band
holds both. The birth epoch is bits [15:4] of the 16-bit tile counter, so
both wrap at 65,536 cycles, and the level an output unit computes with the
charge taken off the clock equals the level of the charged birth modulo
4,096. The admission unit takes bits [15:4] of the presentation cycle without
a charge, and both senders give the level of the cycle in which the flit is
on the link. A front whose count stopped at 2047 ties with a newer head once
that head reaches 2047, and round robin decides, as the specification says.
With one class a head of the hot spot of R6-1 waits at most 18,144 cycles,
so its level stays at or below 1,134 and never saturates, reads 0 or wraps. In the
case of R6-3, while ``P`` waits, the restated bound counts ``Q`` by condition
2 from about cycle 34,800, when ``Q`` can first reach 2047, and by condition 3
from cycle 65,008. In the case of R6-4 the late frame falls inside the
464-cycle window of condition 1. The single comparison of the switch
allocator gives the same order as the two it replaces, equal levels included. The review added router test ``tier_age_top_hold`` and ran it with
``tier_age_long_wait``, ``tier_age_hot_spot`` and the rest of the router
suite, and ran ``tier_age_top_hold`` on a copy of the RTL whose front count
does not stop at 2047. It did not run synthesis, the formal tasks,
``formal_sva``, the top-level suites or the gate-level check, and it did not
check the synthesis figures given for the change.

Rows F-1 to F-7 come from a review of the change that gives an outcome to a
state table word lost in both copies, with the flow fence, the
``FLOW_FENCED`` kind and the ``FLOW_RESET`` register. The review worked from
the statement of work and the interface specification and design description
of the change. It read the RTL of the admission unit, the egress decision
stage, the egress error reports and the register block where a case needed
it, and the state table wrapper with its write-back on the branch that adds
it. It worked these cases by hand: table 0 lost at a head while open, ordered
or reserved packets of the flow are outstanding and are acknowledged after
the fence, table 1 lost at a sequenced acknowledgement that meets a head of
its flow, table 4 lost at a reserved head in discard, beside an in-order
packet of the flow in the ready queue and beside a slot held by another class
of the same source, the reservation across a fence and a reset, the state of
both ends after ``FLOW_RESET`` for each mode of the next packet, tables 2 and
3, the counter identities and the write-back. Outside the rows these showed no
fault. A slot cannot be held by another class of the same source when a
reserved head of that source is decided, because a source holds one
reservation per destination, and the release part of an absorbed
acknowledgement is still applied, so the reservation stays consistent across
a fence and the reset of a drained flow. Three probes were added and pass,
and the one for F-3 is described in its row.
Admission test ``fence_pair`` presents a fresh head one cycle before, in the
same cycle as and one cycle after an acknowledgement that finds its
acknowledged word lost. The head is sent as reserved packet 2 in the first two
cases and dropped in the third, as the concurrency table of the change states.
Egress test ``fence_cases`` (4x4 and 8x8 builds) fences flow 2/1 while its
open packet waits in the ready queue behind a stopped sink and flow 4/2 while
the port is disabled, then resets both. The queued packet is delivered, the 9
fenced packets are retired with matching ``TX_DISCARDS`` and acknowledgements,
and 8 packets in all three modes are delivered from number 0 after the resets.
The existing ``fence`` tests of both benches were run again and pass. No
top-level, gate-level or formal run was made, the write-back branch was read
but neither merged nor simulated, and the register block path of
``FLOW_RESET`` was read but not run.

Rows F-8 to F-11 come from a review of the two changes that answer rows F-1 to
F-7. The first retires a packet whose descriptor word is lost, reports a packet
retired for a fenced flow as ``FLOW_FENCED`` and lets a read take the value held
for a pending write-back. The second adds ``FLOW_FENCE``, the ``DRAINED``
status, a procedure that resets one flow while the others run and the late
report of a second fence start at the admission unit. The review worked from the
statement of work and the interface specification and design description of both
changes. Both branches were merged again when their RTL was committed, and the
review read the admission unit, the register block and the tile statistics of
the second change and the reader, descriptor unit and table wrapper of the
first, where a case needed it.

It worked these cases by hand. A table 2 word lost for an in-order packet of 3
pages at a 4x4 port, while other packets hold 67 of the 76 pages of the in-order
region, leaves 67 pages in use and one descriptor fewer, sends no
acknowledgement because the packet was acknowledged at its append, and moves the
ready queue on. A table 3 word lost for a 40-flit slot packet walks its 10 pages
in 10 cycles and sends the release to the source named by the slot, so the
source can reserve again. A walk returns the pages of an ``n``-flit packet in
``n/4`` cycles, which is never slower than delivering it, so the stall rule ``R
* 1088 <= STALL_LIMIT`` still keeps a draining port out of discard. A word found
lost while the port is in discard or disabled retires its packet once and counts
it once in ``TX_DISCARDS``, as the discard would have. A read of a word whose
write-back is pending takes the held value when the other copy is damaged, so
the word is not lost.

``DRAINED`` can read 1 while packets of the fenced flow still wait in the ready
queue of the destination or are still landing there, because the acknowledgement
leaves at the append. Their ready FIFO entries already carry their outcome, and
the reset changes only the expected-number flag and the fence, so this is safe.
A sequenced acknowledgement still on the acknowledgement mesh keeps the bit at
0. A ``FLOW_FENCE`` write reaches the admission unit 2 cycles after its access
phase, a head decided in that cycle is counted in ``DRAINED`` 3 cycles later,
and the register block holds a ``DRAINED`` read for 8 cycles after the write,
which leaves 6 cycles of margin. The bit can stay at 0 for ever only when the
destination stops draining with ``STALL_LIMIT`` 0, a case that the progress
bound leaves out. After the reset the first packet takes number 0 and is sent
open, or ordered when its flow sent a head in the last two idle periods. After
an open packet 0, a second packet sent while it is outstanding is reserved if
the reservation is free and otherwise waits for the release of an earlier
reserved packet, which always comes, and it waits in its slot until packet 0 is
appended. A fence and a
reset of one flow that take effect in one cycle leave the flow reset in both
units, and the start report of that fence only makes software pause the flow
again. After every case ``RX_PACKETS`` less counters 13 to 15 equals the frames
dropped for a fence, those of ``FLOW_FENCE`` included, and the sum of counters
13 to 15 equals that of ``TX_PACKETS`` and ``TX_DISCARDS`` once traffic has
drained. Outside the rows these cases showed no fault.

On the RTL of main, admission test ``reset_edge`` (added by this review) resets
flow 14/2 after its acknowledged word was lost, with a fresh head of the flow
presented from 3 cycles before to 3 cycles after the reset. The head that
entered the stage in the cycle in which the reset took effect was decided with
the words read before the reset, which still counted one open packet
outstanding, so it was sent as packet 2 reserved and the admission checker
stopped the run. The destination would expect 0 and hold packet 2 in its slot,
so the next frame of 14/2 would wait at admission for ever and stop ingress 5.
The second change clears the entry flags of such a read, and ``reset_edge``
passes on the merged branch beside the change's own test ``drain``.

Admission test ``pending_lost`` (added by this review) damages copy 0 of the
acknowledged word of flow 9/1 in the head RAM, which a head then finds, keeps
its write-back waiting behind 48 acknowledgements in consecutive cycles and
damages copy 1. The next head of 9/1 is sent as packet 3 reserved without a
fence, ``ECC_UNCORRECTED`` counts 2 reads, and the write-back repairs both
copies once the acknowledgements stop. With the table wrapper before the
change, the same head is dropped as fenced.

Egress test ``lost_landing`` (added by this review) loses a table 2 or 3 word of
an open packet, or of a reserved packet in its slot, whose tail flit is held on
the link, and releases the tail 0 to 11 cycles after the sink is released, the
port stalls or the port is disabled, in 24 rounds of 5 and 13 flits (8 for a
slot packet in the 8x8 build). With a stalled or disabled port, and with a lost
table 2 word, every round retires the packet with one ``TX_DISCARDS``, no drop
report for its flow, the release of a slot packet and every page, region page,
descriptor and slot returned, and the tail that lands during or after the
retirement is dropped. With a running sink and a lost table 3 word the same
holds whenever the tail's progress word comes after the take, also in the first
cycle of the walk, and the packet is delivered when it comes at least a cycle
before the take. The rounds in which it comes in the take cycle fail as row F-11
describes.

The merged branch passes the admission suite (27 tests) and the register bench
suite (5 tests). Of the 76 egress tests 72 pass, and the four ``lost_landing``
tests of row F-11 are listed as known failures and were run alone. No top-level,
gate-level or formal run was made, the table wrapper bench was not run, and
nothing was synthesized.

Rows R8-1 to R8-5 come from a review of the change that answers row R7-1. A
head granted at level 2047 is sent on with a stand-in birth of ``now[15:4] -
2047`` for its link cycle, so it arrives at 2047, and the age limitation and
the reading of conditions 2 and 3 of the progress bound are restated. The
review worked from the statement of work, the interface specification and the
design description. It read the age logic of the input unit, the output unit,
the switch allocator and the input unit checker, and the scoreboard of the
router bench. It worked the class 1 head of the 8x8 hot spot in every class
with the reset values and with ``C0_RATE`` 192, a stand-in head held away from
a VC front, two heads at one input port, ties at the top level, the escape VC
and ordered packets, conditions 2 and 3 in port terms, the flit and side word
widths, the flop budget and the formal task. Outside the rows these showed no
fault. A head that waits 40,000 cycles at the front of its first router,
40,000 at the second and 16,768 at the third holds 2047 from 32,752 cycles
after presentation plus 32 for every earlier hop. It leaves each front with a
new stand-in and arrives at 2047 at the second and third inputs, where before
the change it reached the third input at level 900 because its charged birth
had wrapped. With ``C0_RATE`` 192 and waits of 100,000, 100,000 and 90,304
cycles the head keeps 2047 through all four wraps, because a front holds 2047
through any wrap and every link carries a new stand-in. Ordered packets of a
flow keep their order whatever the levels, because they share one path of
escape VCs and the egress reads neither birth nor level. A packet can hold
2047 only after its charged birth has read 2047, at least 32,737 cycles after
presentation, and a flit can read 0 or a wrapped level only from 65,024 cycles
after presentation, when condition 3 already applies. Conditions 2 and 3 in
the port terms of rows R7-2 and R7-3 therefore still cover the change. Ties at
2047 go by round robin, so a head that has waited 96,768 cycles can follow one
that has just reached the top, as the age limitation bullet states. The flit
stays at 407 bits and the side word at 37 bits. The change adds a top flag per
input port for the first iteration and one per output slot. On the change,
before the later rewrite of the input unit interfaces, ``make synth
BLOCK=router`` gives 106,394 cells, 6,955 flops and +252 ps of worst setup
slack at WC, against 105,074 cells, 6,945 flops and +187 ps in the last run
before it. That leaves 45 flops under 7,000 and 351 cells under 5% above
101,662. In the proof of ``router.sby`` a front can read 2047 when the birth
is the later of the two values, so the stand-in path is reached, but no
property reads birth or level. The review added router tests
``tier_age_top_body`` and ``tier_age_top_escape``, which fail before and after
the change. Both pass in a copy of the bench, not committed, in which the old
packet reads 2047 from its own birth and the top head waits 1,000 or 1,500
epochs behind the blocker. With the change the 42 other router tests pass,
``tier_age_top_next`` among them. The ``progress`` task of ``router.sby``
passes at depth 12 and ``order`` at depth 11 on the change. The review did not
run the other formal tasks, ``formal_sva``, the top-level suites or the
gate-level check.

Rows R9-1 to R9-5 come from a review of the change that answers row R8-2.
Each side word gains ``arrived_top`` and ``arrived_high`` from the link level,
and the two side registers behind each VC front keep a count of epochs that
stops at 2047 in place of a birth epoch. The review worked from the statement
of work, the interface specification and the design description, and read the
age logic of the input unit, its checker, the switch age arbiter, the output
unit and the synthesis wrapper of the RAMs. It worked a head that arrives at
2047 and waits 1 to 4 places behind its front, heads that arrive at 1023, 1024
and 2046 and wait on both sides of their limits in the side RAM and in the
registers, a head that moves to two places behind in the cycles around its
limit, a side RAM read of the address written in the same cycle, a stand-in
birth across the wrap of ``now[15:4]``, two heads at 2047 on the two VCs of
class 1 at one input port, reset, and the widths and flops that the design
description states. Outside the rows these showed no fault. A forwarded side
word takes both bits from the arriving flit, whose birth is at most two cycles
old, so its count is right. The stand-in always reads 2047 on the link, so the
wrap of ``now[15:4]`` changes no level. Two heads at 2047 tie in the age
arbiter, the first one past its round robin pointer goes first and the pointer
then passes to the other, as tier 4 says. The counts behind the fronts need no
reset, because entries beyond ``held_q`` are never read, and ``held_q`` and
``elapsed_q`` are reset. The side word is 39 bits,
and the only new flops are the two bits of the forwarded side entry of each
input port, 10 per router. The review added router tests
``tier_age_escape_place``, ``tier_age_escape_limit``,
``tier_age_escape_limit_high``, ``tier_age_top_edge`` and
``tier_age_escape_boundary``, and ran them with ``tier_age_top_escape`` on the
change. All pass except ``tier_age_escape_boundary`` (R9-3). On a copy with the
RTL before the change, ``tier_age_escape_place``, ``tier_age_escape_limit`` and
``tier_age_top_edge`` fail. The review did not run the rest of the router
suite, synthesis, the formal tasks, ``formal_sva``, the top-level suites or the
gate-level check, so the cells and timing of the 80 count steppers per router
are not known.
The fixes of rows R9-1 to R9-4 are applied. The fix of R9-3 is made in the
RTL, and the interface specification keeps its rule, now stated by cycle.

Rows S-1 to S-11 come from a review of the change that adds a source fair
share term to the birth epoch. The admission unit of each tile keeps a lead
``L`` that grows by the declared length times ``PERIOD`` at every head and
stamps adaptive heads later by ``floor(s/16)`` cycles, routers bound the
charged birth of flits sent on escape VCs of network ports, and the zero band
grows to the top 128 epochs. The review worked from the statement of work, the
interface specification (Classes and arbitration, Source fair share, Progress
bound, Reset and configuration, Register map) and the design description, and
read the lead and stamp of the admission unit and its checker, the escape
bound of the output unit and its checker, the register block, the package, the
tile and the age arithmetic of the input unit and its checker. It also read the
progress bound of the top-level scoreboard as changed for the rule. It worked
these cases by hand. A lead of 64 epochs with 14 hop charges in the 8x8 build
leads the clock by at most 92 epochs at a router input with no travel time and
by 94 on an ejection link, which the egress does not read. At 3 cycles a hop
both come to at most 92, and load only lowers them, so the 128-epoch band
holds every lead with 36 epochs to spare. A clamped flit leads the clock by at
most 29 epochs. A stand-in birth takes precedence over the bound, so a packet
at 2047 keeps it. The bound is applied per flit with the hop count of the head
kept per escape VC. A body flit is not sent later than its own charged birth,
and a flit that left one hop at or below the bound meets no bound at the next,
because its charged birth and the bound both grow by ``AGE_HOP`` per hop while
the clock advances. A clamped flit arrives at level 0 with ``arrived_top`` and
``arrived_high`` clear, and its 3,968-epoch limit counts from the bound it
carries. A birth that leads the clock reads level 0 on the link, so
``arrived_high`` does not meet a lead. Ordered
packets are charged to ``L`` but never stamped, and reserved packets are
stamped like open ones and land in their slots, where no birth is read. The
fabric has a single reset, which clears ``L`` together with every packet in
flight. ``WINDOW`` written below ``L`` caps ``L`` in the next cycle, and a
packet stamped while the rule was off carries no lead when it is turned on.
Outside
the rows these cases showed no fault. The stamp was also worked across the wrap
of the 16-bit clock and for heads held at admission (S-2, S-3), the rule turned
off and ``FAIR`` written under traffic (S-8), and the restated progress bound
(S-2, S-4). The review added two probes, which fail on the change. Admission
probe ``tb_admit_fair_hold`` is described in S-2, and register block probe
``tb_csr_fair_on`` in S-1. A later admission commit, which forms both link
levels ahead of the mode select and leaves the stamp as it was, was merged and
both probes were run again on it with the same results. The first step of ``make lint`` (Verilator
``-Wall`` on the 4x4 fabric) fails as S-10 describes. The Yosys elaboration
check of the 4x4 build without its flattening step passes, with no undriven
net reported, although S-1 leaves a configuration bit undriven. The review did
not run the router, admission, top-level or 8x8 suites, synthesis, the formal
tasks or the gate-level check.

Rows M-1 to M-4 come from a review of the change that sends a packet open only
when its flow is idle, rule 1 of Flows and admission modes. The review worked
from the statement of work and the interface specification, and read neither
the RTL, the testbenches nor the design description. It worked ordering
across period boundaries (heads at cycles 127, 255 and 256, and at 0, 200 and
383), open, reserved and ordered packets with a reservation shared by two
classes, the own port, forced dimension order, fenced and unfenced flow
resets, flows fenced at either end, a disabled destination and a port in
discard. It also worked the store argument, the number range, the progress
bound, acknowledgements and ``DRAINED``, a lone 4x4 source, the zero-load
latency of a single stream, the source fair share and 8x8 saturation and
fairness. Outside the rows these showed no fault. Its throughput figures came
from a model of the admission rules written outside the project (one source,
rules 1 to 4, a round trip of ``4H + 7`` cycles and ``6H + 11`` as a slow
case), not from simulation, and the review ran no RTL. The fixes of rows M-1
to M-4 are applied.

Rows H-1 to H-12 come from a review of the change that holds destination
space, in which every packet enters the mesh only into reorder store space
that its source already holds at the destination, by a standing share and
leases from a pool, the egress restores order by sequence number for every
packet, and the mode chooses only the route. The review worked from the
statement of work and the interface specification (End-to-end ordering,
Classes and arbitration, Errors, Flow reset, Stall and discard, Registers,
Simultaneous events, Known limitations) at both builds, and read the
admission part of the design description, the package, the admission and
grant testbenches and the lone-source top-level tests, but no RTL body. It
worked two sources waiting for 72-page grants at one destination, an ACK and
a GRANT to one source in consecutive cycles, an idle period boundary at a
decision, a flow reset with waiting packets, a stopped sink with the stall
limit off and at 4096, the number range and the widths of the space fields,
the egress message queue, the quotas of the grant unit and the rate of a lone
port. Rows H-1 to H-6 are faults and rows H-7 to H-12 hold. Rate figures
marked as from the review's model come from a model of the admission rules
written outside the project (one source, every sink ready, an
acknowledgement ``4H + 11 + (n - 1)`` cycles after its head and a grant
``2H + 10`` or ``2H + 20`` cycles after its request, one head at a time). Two
of them were measured on the admission unit itself, in a copy of
``tb_admit`` with two cases added outside the tree. The top-level 4x4 bench
does not build on this branch, because the fabric does not yet instantiate
the acknowledgement router with its space ports, so no top-level test was
run. The review added the rule "acknowledgement beside an asking decision"
to ``space_msg`` and the model ``space_quota``, each with broken copies, and
runs broken copies on one thread, because ``broken_no_return_at_request``
failed with ``"no deadlock"`` instead of its own message in one run of four
on two threads. That copy leaves out the new rule, which only shortens
traces and would otherwise reach the deadlock first. ``make model`` passes
all 19 checks.

Rows H-13 to H-26 come from a review of the revised held-space rules. A
source returns lease only with a request, after a wanted acknowledgement and
on a RECALL, which the grant unit sends to every other lease holder while its
chosen request does not fit. A request is also made after a send that leaves
less free space than its cost, only when ``free + POOL - lease`` covers that
cost, for ``min(72, POOL - lease, max(c - free, share + lease))`` pages. A
decision acts before a message of its destination in the same cycle, a head
that fits and waits only for a credit keeps its cost when lease is returned,
and the egress sends acknowledgements and grant unit messages through one
port in round robin. The review worked from the interface specification and
the rows above, read the admission and grant testbench scripts that it names
as read in full, and opened no RTL body. It worked rows H-7 to H-12 again on
the revised rules and rewrote those whose rules are gone. Rows H-13 to H-17
are faults and rows H-18 to H-26 hold.

Rate figures come from ``model/space_rate.py``, a cycle model of the rules
added by this review. It keeps the one-message ports of both ends, the sink
at one flit per cycle and the grant unit with its recalls, and leaves out
classes, credits, reordering and every contention in the meshes. A head
reaches the egress decision ``3H + 6`` cycles after it is sent and a message
takes ``H + 4`` cycles, so without queueing an acknowledgement reaches its
source ``4H + 11 + (n - 1)`` cycles after its head and a grant ``2H + 10``
cycles after its request. Its variant ``earlier`` restores the give-back
after every acknowledgement while a request is outstanding and drops the
request after a send, and the one-flow check at 0.97 fails on it (0.412 at
one hop, 0.154 to the own port), so the model sees the fault of row H-1. The
review ran no RTL, top-level or Murphi check. The Murphi models of ``make
model`` were brought to the revised rules afterwards.

The last column names the test or run that covers each row, and says where it has not been run yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - An open packet waiting for region space is admitted in the same cycle
       that the reserved packet after it is written to its slot. Both decisions
       read the old expected number, the slot is checked before the write is
       visible and never again, so the reserved packet and its source's
       reservation are stranded.
     - critical
     - All head decisions of an egress pass one stage, one per cycle, with the
       expected-number and slot tables forwarded, and the slot is checked after
       every append, retirement and slot write.
     - egress ``predecessor_meets_reserved`` (offsets -1, 0 and +1 required),
       ``reserved_after_append`` (reserved decision one and two cycles after
       the append, which reach the forwarded write and the expected number
       RAM) and ``release_beside_decision``, and the cycle-level model
       ``order_pipe`` (``make model``)
   * - DR-2
     - A 288-flit in-order head needs 72 free pages at a busy port that drains.
       Short heads that fit take every few freed pages, so the large head and
       the ordered streams behind it wait indefinitely.
     - critical
     - Waiting in-order heads are admitted oldest first, and no later in-order
       head is admitted while the oldest does not fit.
     - egress ``large_head`` (288-flit heads among short heads, sink ready
       90% of cycles, checked against a bound). The top-level version is not
       written yet
   * - DR-3
     - A sink stops while presenting the first beat of a 288-flit packet. The
       interrupted packet keeps its pages and descriptor, so a large in-order
       packet never fits and its source and the interrupted packet's source
       both freeze.
     - critical
     - On entry into discard the interrupted packet is retired at once, later
       packets are retired from the landing buffers, and a closing beat ends
       the open frame when the sink returns.
     - egress ``stall_held_not_last``, ``stall_held_last``, ``sink_stops``
       and ``head_wait_discard``, and top-level ``dead_sink``
   * - DR-4
     - A double-bit error in the stored sideband of a body flit loses its
       flit type. Read as body when it was an error tail, the VC is never
       released. Read as tail, the VC is freed while body flits follow.
     - critical
     - Flit type, poison and error flag are kept as two copies with
       independent check bits on every flit, like the routing and ordering
       fields of the head.
     - router ``ecc_double_header`` and ``ecc_mix`` (double errors in one
       copy of the control or header fields), egress ``ecc`` and
       ``landing_upsets``
   * - DR-5
     - Back-to-back one-flit packets into a double-width store that alternates
       reads and writes run at half rate, and a port in discard backs up the
       mesh.
     - critical
     - The store writes one flit and reads one flit every cycle, and discard
       retires packets from the landing buffers without the store.
     - egress ``line_rate``, ``line_rate_one_vc`` and ``line_rate_discard``
       (4,000 one-flit packets in 4,000 to 4,002 cycles)
   * - DR-6
     - Counting the registers on a one-hop path gives 15 or 16 cycles against
       a target of 11.
     - critical
     - Admission and expected-number tables in flops read in the same cycle,
       admission writing straight into the local router, and a bypass from
       landing buffer to output register, for ``3*H + 6``.
     - top-level ``latency`` in the 4x4 build and ``latency8`` in the 8x8
       build (3H + 7 at every distance since the admission stage register
       added a cycle, 3H + 6 before)
   * - DR-7
     - With one class in use, two atomic VCs of 8 flits per port cannot hold
       enough packets for 0.8 flit per cycle on a central link, and the
       estimate saturates at 0.34 to 0.39.
     - critical
     - VCs of 16 flits and escape VCs reused as soon as the previous tail is
       sent. The measurement setup is fixed in the specification before any
       measurement. If the target is still missed, a head may enter a
       non-empty adaptive VC that can hold the whole packet.
     - top-level ``throughput8`` in the 8x8 build (``make test8``): 0.344
       flit per cycle per node at offered load 1.0, so the target is missed.
       A trial of the remedy measured 0.351 at offered 0.5 and 0.344 at 1.0,
       because packets longer than the buffer still need an empty VC, and it
       was not kept
   * - DR-8
     - A source streaming to one destination waits for every acknowledgement
       of delivery, and ordered packets on one atomic escape VC idle five
       cycles after every tail, so 64-byte frames run at 29% of port rate.
     - major
     - Escape VCs are not atomic, and the sequenced acknowledgement is sent
       when a packet is appended to the ready queue. Measurement later showed
       that a flow whose acknowledgements return within one packet time sends
       every packet open, and the atomic adaptive VC of the local link then
       cost three cycles per 20-flit packet, so a head now follows a tail into
       either VC of the local link with one credit.
     - router ``escape_stream`` (no gap between packets on one escape VC)
       and top-level ``stream``, which checks 0.90 flit per cycle and
       measured 0.974 with 2-flit frames and 0.998 with 20-flit frames
   * - DR-9
     - Two allocator iterations with tiers, correction plus crossbar, and the
       admission read-modify-write each exceed the 2.5 ns cycle.
     - critical
     - Lookahead routing, tier inputs registered a cycle ahead, one iteration
       in each of stages 1 and 2, payload correction at the next write, and
       outstanding counts kept as up/down counters with forwarding.
     - ``make synth BLOCK=router`` (+135 ps at the slow corner before
       placement with the link age level, from a link route bit through
       iteration 1 to a class pointer, worst path of each stage in the
       synthesis results) and
       ``make synth BLOCK=egress`` (+199 ps). Tile synthesis not run yet
   * - DR-10
     - A source has open packets outstanding to two destinations in one class.
       An acknowledgement that does not name its sender credits the wrong
       destination, and the next open packet overtakes its predecessor.
     - critical
     - Every acknowledgement names the acknowledging node, and every egress
       asserts that an unreserved head carries the expected number.
     - admission ``two_destinations``, egress ``acks``, the egress checker
       assertion on unreserved heads and top-level ``two_ackers`` (4x4 build
       run, 8x8 not run)
   * - DR-11
     - With duplicated fields a flit is about 400 bits, so the buffers, flop
       count and the 4x4 cell count were understated.
     - major
     - Budgets restated. The 4x4 build is placed and routed at reduced sizes
       as the sign-off rule allows.
     - ``make synth`` of the router (98,080 cells, 6,824 flops, 40 macros,
       with the side fields in a side RAM) and egress
       (154,319 cells, 46 macros). Tile synthesis not run yet
   * - R2-1
     - A reserved packet is dropped before its predecessor arrives. If its
       number is simply freed, the expected number never reaches the packets
       after it and the flow stops.
     - critical
     - The packet to be dropped keeps its number and pages in its slot, is
       appended when its number becomes expected and is dropped at the head
       of the ready queue, so the expected number never skips it.
     - egress ``dropped_reserved``, ``late_error_tail``,
       ``promote_then_output`` and ``slot_at_discard``, model ``order_msg``,
       top-level ``malformed_random``
   * - R2-2
     - A sink that stops, or accepts one beat just inside every stall
       interval, can keep the TREADY timeout from firing while in-order heads
       wait for region space, so traffic between other ports waits behind
       them in the shared escape VCs without bound.
     - critical
     - The stall criterion also fires when an in-order head has waited for
       region space for the stall limit, which bounds the blockage by the
       stall limit. Traffic between other ports can still be delayed by up to
       about the stall limit, which is listed as a known limitation.
     - egress ``head_wait_discard`` and top-level ``trickle_sink`` (4x4
       build run, 8x8 not run)
   * - R2-3
     - Iteration 2 of one slot runs beside iteration 1 of the next. Without
       exclusion both can grant the same output VC to different packets, or
       spend the same credit twice.
     - critical
     - Iteration 1 excludes every input VC, output VC and credit that the
       overlapping iteration 2 can still take, using registered stage 1
       results.
     - router checker assertions (no common input or output VC between the
       overlapping iterations, one owner per output VC) under every router
       test, and the bounded proofs ``packets`` and ``links``
       (``make formal``)
   * - R2-4
     - After a stall, the closing beat is sent although the held beat already
       carried TLAST, so the sink sees an extra one-beat frame.
     - major
     - The closing beat is sent only when the held beat lacks TLAST.
       Otherwise the packet counts as delivered.
     - egress ``stall_held_last`` and ``stall_held_not_last``
   * - R2-5
     - An 8-bit age that saturates ties every waiting packet under a hot
       spot, so far sources lose to near ones and starve.
     - major
     - The head carries a 16-bit birth time stamped at the ingress, and the
       age level is ``(now - birth) >> 7`` saturated to 8 bits, which covers
       about 32,000 cycles, longer than the longest fair wait of 63 x 288
       flits.
     - router ``tier_age`` (oldest head first). The 8x8 fairness run
       (``make test8``) has not been run
   * - R3-1
     - Two VCs of one input port, each holding four or more flits, are
       granted in one cycle, one by iteration 2 of slot ``S`` and the other
       by iteration 1 of slot ``S + 1`` after its credit returned. Both need a
       side RAM read and the port has one. If the read is instead issued with
       the buffer read address, one per slot, a VC granted in two consecutive
       cycles has an empty next register at the second grant, because the
       read data arrives a cycle later, and one-flit packets run at half rate.
     - critical
     - Each VC keeps its three oldest unsent flits in registers. The side RAM
       is read in stage 2 of the granting slot, one read per input port per
       slot, and the read data can go straight to the front.
     - router ``side_refill_overlap`` (two VCs of one port granted by the
       overlapping iterations in one cycle) and ``escape_stream_deep``
       (one-flit packets every cycle on one escape VC with 3 to 16 flits
       buffered), both passing
   * - R3-2
     - A one-flit packet at the front of a VC is granted while a head arrives
       behind it, or a head arriving into an empty VC loses its first request.
       In the next cycle the head is at the front, but its birth epoch was on
       the link and in neither the front nor the next register, so its
       registered level is stale and the oldest-head tier picks the wrong
       head.
     - major
     - The front level is registered from the birth epoch of the flit that
       will be at the front in the next cycle, taken from the registers, the
       side RAM read data or the link.
     - router ``tier_age_arrival`` (both kinds of arrival reached), passing,
       with the input unit checker comparing every buffered front level with
       the level of the birth written at its address in every router test
   * - R3-3
     - A VC holds flits F1 and F2, and F1 is granted but stays in the buffer
       until stage 3. If F3 arrives in the next cycle and counts both buffered
       flits as ahead of it, it is written only to the side RAM. No read was
       due at the grant of F1 and the grant of F2 reads the flit after F3, so
       F3 never reaches the registers and the VC stops with its credit held.
     - critical
     - A flit counts as unsent until it is granted, and the unsent flits at
       the start of the cycle decide whether an arriving flit goes into the
       registers.
     - router ``side_refill_offsets`` (a flit arriving with zero to four
       unsent flits and one granted flit ahead while the VC sends), passing
   * - R3-4
     - A VC holds F1 and F2, F1 is granted and F3 arrives in the same cycle
       with two flits ahead, so F3 is written only to the side RAM and the
       refill read for it falls on the address being written. The 1R1W RAM
       returns the old word, so the VC takes the type and route of the flit
       stored there 16 flits earlier, which can release the output VC in
       mid-packet or send a body flit as a head. An ordered stream of one-flit
       packets with two flits waiting meets this every cycle.
     - critical
     - A side RAM read of the address written in the same cycle takes the
       side fields of the arriving flit instead of the read data.
     - router ``side_ram_same_address`` (a west escape stream held at three
       or four unsent flits is granted by iteration 2 while a flit arrives)
       and ``escape_stream_deep``, both passing. With three side registers
       the read meets the write only for an iteration 2 grant of a VC with
       three unsent flits and an arrival, because an iteration 1 grant reads
       a cycle later. Formal does not catch it, because the flit served by a
       same-address read leaves at step 11 at the earliest, beyond depth 11.
       A copy of the input unit with the fault passes ``deep_links`` and
       ``deep_packets`` (``dv/formal/side_fault.sh``)
   * - R3-5
     - The formal bench uses two-flit buffers, where a flit never has two
       unsent flits ahead of it. Every flit then goes into the registers, and
       the side RAM read, its bypass and the same-address case are
       unreachable, so the proof that no flit is lost or duplicated misses
       R3-3 and R3-4.
     - major
     - The formal bench uses buffers of at least four flits, so a flit can
       arrive with three unsent flits ahead. The verification plan still
       gives two-flit buffers and must be changed to match.
     - ``deep_links`` (the ``links`` and ``order`` groups with four-flit
       buffers, depth 11) and ``deep_cover`` (``make formal``), and
       ``deep_packets`` (the ``framing``, ``packets`` and ``routes`` groups
       with four-flit buffers on the local and west inputs, depth 11, run on
       its own), passing. The side RAM read is reached at step 7 and its flit
       leaves at step 10. Both bounded tasks pass with the R3-4 fault in a
       copy of the input unit, so that fault is caught only by the router
       tests of R3-1 to R3-4 and the input unit checker. The other tasks keep
       two-flit buffers
   * - R3-6
     - A single-bit error is injected into one route copy in the side RAM
       word of a buffered head. The interface specification gave no count or
       error report for it, so a testbench written from it cannot check
       ``ECC_CORRECTED`` or ``HDR_REPAIRS``.
     - minor
     - An error in a side RAM copy is counted as an error in the same copy of
       the flit, at the same place and VC and at most once per flit.
     - router ``ecc_side_ram`` (single and double errors in each side RAM
       copy, alone and with an error in the flit), passing
   * - R4-1
     - The formal environment assumes on every input, the local one
       included, that a head enters VC 0 only when all of its credits are
       back (``send_adaptive_atomic``). A one-flit packet on the local VC 0
       followed in the next cycle by a head sent with one credit is now
       legal, but neither the proof nor ``tb_formal_sva`` ever sends it, so
       the proof that no flit is lost, duplicated or interleaved within a VC
       does not cover two packets in the local adaptive VC.
     - major
     - The assumption must hold on the four neighbour ports only, with the
       local sender following the local link rule, and a cover property must
       show a head entering the local VC 0 behind a tail before every task is
       run again.
     - ``make formal`` (every task, with cover ``local_head_follows_tail``
       reached at step 3) and every ``formal_sva`` test, each of which fails
       if no local head followed a tail, passing
   * - R4-2
     - The upstream model of the router bench sends a head into an adaptive
       VC only when all of its credits are back, on the local port too, and
       no cover point names the local case. No router test therefore sends a
       head into the local VC 0 behind a tail, so the input unit's handling
       of that case (the next head becoming the front when the tail leaves,
       a head arriving in the cycle the tail is read, an error tail ahead of
       the head) is checked only through the top-level scoreboard.
     - minor
     - The local sender of the router bench must follow the local link rule,
       and a cover point must record a head that follows a tail into the
       local adaptive VC.
     - router ``local_follow`` (heads one cycle after tails and on one
       credit, behind error tails, leaving north or on the escape VC),
       passing; the local source of the router bench follows the local link
       rule in every router test. No cover point records the case yet
   * - R5-1
     - Classes 0 and 1 are both backlogged at one port with ``C0_RATE`` 128,
       ``C0_BURST`` 64 and weights 1 and 7. Class 0 should receive 0.5625 of
       the port and receives 0.509 to 0.522 of 10,000 flits (seeds 4, 11, 12
       and 13). A class 0 head is taken in profile only when one is waiting
       at the front in the decision cycle. Under load both class 0 landing
       VCs are mostly writing admitted packets, a class held for region space
       cannot be overtaken, and a class 0 head chosen by the round robin is
       charged to its quota while the bucket stays full, so the bucket gain
       is lost. The interface specification only says class 0 can receive
       less, which gives no figure for the strict priority the statement of
       work asks for. The change's own test of that floor fails and is not
       listed as a known failure.
     - major
     - While the port is loaded class 0 must count as requesting in the first
       tier whenever a landing VC of its own is busy, and be held for its next
       head as a weighted class is. A class 0 head must be charged to the
       bucket whenever the bucket holds its length at admission. The interface
       specification must then give a class 0 floor of
       ``(C0_RATE/256 + (1 - C0_RATE/256) * w_0 / W) * T`` less the same
       allowance as the other classes. With both changes applied class 0
       receives 0.5587 to 0.5634 of 10,000 flits against a floor of 0.5539
       (seed 4 in ``make test``, seeds 11, 12 and 13 run alone with the same
       arguments). The 288-flit class 3 heads of
       ``large_head_class0_priority`` then wait up to 3,851 cycles, beyond
       that test's bound of 2,475 cycles. That bound came from the oldest-first
       admission of DR-2 and is not the specification's. With ``C0_RATE`` 192
       and classes 0 to 2 backlogged, the specification gives class 3 only
       0.0625 of the port, which cannot carry 288 flits every 1,500 cycles,
       so the test now checks each such head against the progress bound of
       the interface specification. The class 0 floor is stated for a
       ``C0_BURST`` of at least ``L + C0_RATE/256 * (L + 4)`` and no reserved
       packets sent, because the bucket stops gaining while it is full behind
       a head of another class that waits for store space. It is not proven
       for a head chosen in the cycle after a class 0 charge, whose wait can
       start with the bucket near full.
     - egress ``class0_profile`` (class 0 floor, seed 4: 5,587 flits against
       5,539), ``class0_profile_reset``, ``class_shares_reset`` and
       ``class_shares_burst`` (class 0 floor checked whenever the burst
       allows it and no reserved packet leaves in the window), ``large_head_class0_priority`` (progress bound, worst
       wait 3,851 cycles), all passing
   * - R5-2
     - Every class is backlogged with reset weights, ``C0_RATE`` 64 and
       ``C0_BURST`` 1000. In the 10,000 flits from 3,000 cycles after reset
       class 1 receives 1,765, below the stated floor of 1,781
       (``0.1875 * T - W - 2 * L`` with ``L`` 39). Class 0 spends the rest
       of its burst in the window, which costs class ``c`` up to
       ``w_c / W * (C0_BURST + L)`` flits, and the bound has no such term. A
       reserved head is also charged when it is written to its slot and sent
       only when it is appended, so up to 720 flits in the 4x4 build (504 in
       the 8x8 build) can be charged to a class and not yet sent at the end
       of a window. A head taken straight off the link in a loaded cycle adds
       one more packet of overdraw (R5-3).
     - major
     - The interface specification must subtract ``w_c / W * (C0_BURST + L)``
       in the bound, and reserved heads must be charged when they are
       appended, or the bound must also subtract the reserved slots of the
       port. The specification now subtracts both, the second as ``R_c``,
       the reserved packets of the class that have reached the port and are
       not yet sequenced at the end of the window (at most 720 flits in the
       4x4 build). Reserved heads are still charged when written to their
       slot.
     - egress ``class_shares_burst`` (class 1 receives 1,862 of 10,000
       flits against the corrected floor of 1,521) and the other
       ``class_shares`` tests, which check the same floor, all passing
   * - R5-3
     - At a loaded port with no in-order head waiting, class 2 is picked and
       its next head is taken straight off the link. The hold is cleared only
       by a head taken from a landing buffer, so class 2 stays held and its
       next landed head is taken without a new pick and without quota, while
       the design description says the chosen head is held until it is
       admitted.
     - minor
     - Every in-order take of the picked class, including one off the link,
       must clear the hold.
     - egress checker assertion ``link_take_ends_hold``, which fails in six
       egress tests (``random_seed1``, ``large_head``, ``class_shares_mesh8``
       and others) without the fix and passes with it
   * - R5-4
     - The progress argument of the interface specification (step 4) still
       relies on the oldest waiting head being admitted first with at most
       seven heads ahead of it, and its stall rules still start discard when
       the oldest waiting head has waited ``STALL_LIMIT`` cycles. The design
       now counts the wait of the chosen head, and a head of a class of
       weight 0 can be the oldest for longer than ``STALL_LIMIT`` at a
       draining port without discard, which a testbench written from the
       interface specification reports as a missed entry.
     - minor
     - Both passages must name the head chosen by the class tiers, and step 4
       must bound the wait of a head of nonzero weight by one weighted round
       and the pages kept for the held head.
     - interface specification corrected (in-order head decision, progress
       step 4, stall rules), no test of the weight-0 wait
   * - R5-5
     - Software lowers ``C0_BURST`` from 64 to 8 while the bucket is full,
       which the register map allows at any time. The bucket holds 64 flits
       until the next edge, so ``bucket_within_burst`` in the egress checker
       is false in the first cycle of the new value. A probe in the egress
       bench showed the bucket at 64 flits in that cycle and at 8 flits after
       it, and Verilator did not report the assertion.
     - minor
     - The assertion must compare the bucket with the burst of the previous
       cycle, or hold only while ``C0_BURST`` is stable.
     - the assertion compares with the burst of the cycle before, no test
       lowers ``C0_BURST`` while the bucket is full
   * - R6-1
     - The hot spot of R2-5 returns. 63 sources keep 288-flit packets waiting
       for one port, so a fair wait reaches 63 x 288 = 18,144 cycles. Every
       head that has waited 4,080 to 7,167 cycles reads level 255, so the
       heads tie and round robin at each merge decides, which is the failing
       case of R2-5. A head that has waited 7,168 to 8,191 cycles reads 0 and
       loses to every other head. After 8,192 cycles it ranks as if it had just
       arrived. The oldest heads of the hot spot are ranked last. The measured
       fairness runs use 20-flit frames, whose fair wait of 1,260 cycles never
       reaches saturation. In the router bench a head that waited 7,300 cycles
       leaves after one that waited 300, 8,500 after 1,500 and 18,000 after
       4,000, and one that waited 6,000 left after one that waited 4,200 in two
       rounds of four.
     - major
     - The level must not saturate, read 0 or wrap within the longest fair wait
       plus the hop lead. With 16-cycle epochs this needs a 12-bit birth epoch
       (65,536-cycle wrap) and an 11-bit level that saturates at 32,752
       cycles, with the zero band kept for the top 32 epochs only. Each flit
       and side RAM word grows by three bits. Applied as suggested. The input
       unit keeps the age of each VC front as a 12-bit epoch count that stops
       at 2047, instead of a birth epoch and a level, to pay for the wider
       fields in flops.
     - router ``tier_age_long_wait``, passing. A trial that kept the 9-bit
       birth passed it and the rest of the router suite. It counted 64-cycle
       epochs, charged one epoch at routers with odd ``x + y`` and read the
       level as ``d`` below 128 epochs and ``128 + (d - 128) / 4`` above.
       ``hotspot_far8`` then gave 0.882 to 1.197 of the mean with adaptive
       routing and 0.882 to 1.134 with dimension order, outside 15%, and
       ``fairness8`` 0.683 to 1.586, so the trial was not kept. The 8x8
       ``hotspot_far`` run with 288-flit frames has not been run
   * - R6-2
     - The age limitation bullet of the interface specification says a head
       that has waited long is delayed but never starved, because it spends
       3,072 of every 8,192 cycles at level 255. It spends 3,088 cycles there
       (epochs 255 to 447), and round robin among equal levels gives it no
       turn within that window. In the case of R6-1 the port sends fewer than
       11 packets of 288 flits in 3,088 cycles, while with fair service about
       21 waiting heads would be at level 255 at a time (waits of 4,080 to 7,167 cycles and of
       12,272 to 15,359 cycles). A head must win at every router of its path,
       and one that misses the window falls to level 0 and starts again as a
       new packet. No bound on its delay follows.
     - minor
     - The bullet must be withdrawn, or replaced by a bound once R6-1 is
       fixed. Applied. The bullet now gives the saturation at 32,752 cycles
       and the wrap at 65,536 cycles, and the progress bound covers longer
       waits.
     - no test, the bullet is text
   * - R6-3
     - The progress bound counts in ``Y`` only packets that entered before
       ``t_in + 16 + 32*D``, which holds while every level is below 255. A
       288-flit packet ``P`` of class 1 from node 63 to port 0 enters at cycle
       0 and waits behind the hot spot of R6-1. A packet ``Q`` from node 1
       enters at cycle 2,000, outside the 464-cycle window. From about cycle
       6,100 to 7,600 both read level 255 and round robin can send ``Q``
       first. Once ``P``
       reads 0 or has wrapped, every packet entering later outranks it. ``Y``
       then leaves out packets that go ahead of ``P``, and only the slack of
       ``K`` covers them. The bound also keeps the 128-flit term that came with
       128-cycle epochs, and the specification does not say what it stands
       for. A larger term is harmless.
     - major
     - With the fix of R6-1 the window holds for every ``P`` delivered before
       its level saturates, and the bound must say so, or ``Y`` must count every
       packet to the destination that enters before ``P`` is delivered and
       reaches level 255 while ``P`` is there. The 128-flit term must be
       derived or dropped. Applied. A packet counts in ``Y`` when it was
       presented before ``t_p + 16 + 32*D``, or holds level 2047 while ``P``
       is in the fabric, or is presented before ``P`` leaves once ``P`` has
       been in the fabric for 65,008 cycles. The 128-flit term is dropped,
       because heads that tie within one epoch are inside the window.
     - router ``tier_age_hot_spot``: ``P`` is presented 2,000 cycles before
       ``Q``, both wait about 7,000 cycles behind class 0 traffic at one
       output, and ``P`` must leave first, with each head on either input
   * - R6-4
     - ``Y`` counts packets by the cycle their first beat is transferred, but
       the ingress stamps the birth when the first beat is presented. A frame
       presented within the window and held by back-pressure (a packet of its
       source waiting at admission) enters later with its earlier birth. A
       frame presented 100 cycles after ``P`` and transferred 1,000 cycles
       after it outranks ``P`` at a merge where ``P`` has four charges more,
       although it is not counted in ``Y``. With
       128-cycle epochs and no charge this case was limited to a tie in one
       epoch.
     - minor
     - The window must count packets by the cycle their first beat was
       presented, or the ingress must stamp the birth at the transfer.
       Applied. The window counts packets by the cycle their first beat was
       presented, which is the cycle the ingress stamps.
     - no test of a frame held at admission
   * - T-1
     - The discard rules of the interface specification contradict each other.
       Flow 0 to 14 in class 2 sends an open packet ``N`` of 288 flits and a
       reserved packet ``N+1`` of 16 flits. ``N+1`` reaches egress 14 while the
       port is in discard, is not yet expected, and is retired when ``N`` is
       appended, as its payload was dropped as it landed. ``N`` reaches the
       egress after the port has left discard and is delivered. The packets of
       the flow retired in that discard period (``N-6`` to ``N-1`` and ``N+1``)
       are then not consecutive (``RRRRRRDRDD``). With 16-flit VCs the same
       order needs an open packet of up to about 100 flits held in the mesh
       while the reserved packet takes another productive port.
     - major
     - Either the specification must except a reserved packet that reached the
       egress in discard ahead of its predecessor from the consecutive rule, or
       such a packet must be written to its slot in discard and retired or
       delivered by the discard state when it becomes expected. The second is
       applied. A reserved packet that is not yet expected is written to its
       slot also in discard, a packet in its slot at entry is no longer retired
       at entry, and a slot packet is retired if the port is in discard when
       its number becomes expected and is delivered otherwise.
     - egress tests that come with the change, all passing. A reserved
       packet lands in discard ahead of its predecessor in ``slot_in_discard``
       and ``slot_in_discard_mesh8`` (predecessor after exit) and in
       ``slot_in_discard_retired`` and ``slot_in_discard_retired_mesh8``
       (predecessor in discard). A slot packet is held at entry in
       ``slot_at_discard`` and ``slot_at_discard_mesh8`` (predecessor after
       exit) and in ``slot_at_discard_retired`` (predecessor in discard).
       ``slot_at_exit`` writes the slot one cycle before, in and after the
       exit cycle. ``top/dead_flows`` seed 106 on the shared-buffer router
       passes with the change, the flow retiring ``RRRRRRDDDDDD``. The message
       model ``order_msg`` checks that the packets of a flow retired in one
       discard period are consecutive, and fails with the old rule
   * - T-2
     - Port 9 of the 4x4 build enters discard by the region wait. The chosen
       head is an ordered packet ``N`` of 288 flits from node 2 in class 1,
       which has waited at the front of its landing VC for ``STALL_LIMIT``
       cycles, and ``N+1`` and ``N+2`` follow it on the same escape VCs. The
       new text retires at entry only the packets in the ready queue, and
       after entry only packets that reach the egress while the port is in
       discard. ``N`` reached the egress before entry and is not in the ready
       queue, so no rule gives its fate. The text before the change retired every packet
       held by the egress, and the design description still does. A testbench
       written from the new text can expect ``N`` to wait and be delivered
       after exit, and an egress that kept it waiting would not drain its
       landing buffers in discard, which step 6 of the store argument needs.
       A probe in the egress bench with the change found the head retired, so
       the gap is in the text.
     - minor
     - Every head decided while the port is in discard that carries the
       expected number of its flow must be retired from the landing buffers,
       whenever it landed. This covers the chosen head of a region-wait entry
       and every other head waiting at entry. Applied in the discard rules of
       the interface specification.
     - egress ``head_wait_discard`` enters discard by the region wait but
       accepts either fate for the waiting head. In a probe of this review
       built on it, not committed, the port counted one stall event, the
       chosen 288-flit ordered head was retired with its sequenced
       acknowledgement, and the ordered packet behind it was delivered after
       exit. No committed test checks the fate of the chosen head
   * - T-3
     - A flow from node 4 to port 9 has ``N+1`` in its slot. Its predecessor
       ``N`` is appended, and the slot check that follows appends ``N+1`` in
       the cycle in which the stall counter reaches ``STALL_LIMIT``. The new
       text decides the fate of ``N+1`` by the state of the port when its
       number becomes expected, and at entry retires the packets in the ready
       queue, but it does not say whether an append in the entry cycle sees
       the port in discard or is in the ready queue at entry. If it does
       neither, ``N+1`` stays in the ready queue for delivery through the
       discard period. ``N`` is interrupted or retired at entry, ``N+2``
       reaches the egress in discard with the expected number and is retired,
       and ``N+1`` is delivered after exit. The flow shows ``RDR`` and its
       retired packets are not consecutive. An in-order head appended in the
       entry cycle meets the same gap, which the old text closed by retiring
       every packet held by the egress. A probe in the egress bench with the
       change found the flow consecutive at every offset, so the gap is in
       the text.
     - minor
     - The specification must give the outcome, for example that a packet
       appended in the entry cycle is retired with the ready queue, and list
       the pair under Simultaneous events. An append in the exit cycle can be
       left free, because both outcomes keep the consecutive rule. Applied in
       the discard rules and the table of simultaneous events of the interface
       specification, which give the outcome the egress has.
     - a probe of this review in the egress bench with the change, not
       committed. It entered discard by ``PORT_ENABLE`` from 0 to 23 cycles
       after the decision of ``N``, one round per offset, and the promotion
       of ``N+1`` follows that decision by a few cycles. Every round gave
       ``RRR``, ``DRR``, ``DDR`` or ``DDD`` for ``N`` to ``N+2``. No committed
       test moves the entry across the promotion, and the egress model does
       not check that retired packets are consecutive
   * - T-4
     - Node 3 sends an open packet ``N`` of 20 flits and a reserved packet
       ``N+1`` of 48 flits in class 1 to port 9 of the 4x4 build, which is in
       discard. The head of ``N+1`` lands first on the adaptive VC and is
       written to its slot while its body is held in the mesh, and ``N``
       lands on the escape VC and is retired. ``N+1`` then becomes expected in
       discard and is appended and dropped at the head of the ready queue,
       which sends its release. The text gives no fate for the flits of
       ``N+1`` that have not landed, and does not say whether the drop waits
       for them. If the release leaves at the drop and the later flits are
       still written to the slot, the next reserved packet of node 3 to port
       9, sent in class 2 on another VC, can land first and be written into
       the same pages. A reserved packet then no longer owns its slot (step 1
       of the store argument) and can be delivered with the data of another.
       A probe in the egress bench with the change shows that the egress
       drops the late flits, so the gap is in the text only.
     - minor
     - The specification must say that a slot packet retired before its tail
       has landed has its later flits dropped as they land and that its release
       does not wait for them, which is what the egress does. Applied in the
       discard rules of the interface specification.
     - a probe of this review in the egress bench with the change, not
       committed, in the 4x4 and 8x8 builds (``N`` of 5 flits, ``N+1`` of 48
       and 8 flits). The release of ``N+1`` left 2,884 cycles before its held
       tail landed, the next reserved packet of
       the source was written to the slot a cycle later, and it was delivered
       intact after exit. No committed test covers the case
   * - T-5
     - Egress ``slot_at_discard`` and ``slot_at_discard_mesh8``, which pass
       on the egress before the change and are named in row R2-1, check the
       rule that the change removes. A reserved packet lands in its slot, the
       port is disabled for 10 cycles while its open predecessor is held back
       by a 200-cycle delay, and the test fails if the reserved packet is
       delivered. Under the new text the predecessor becomes expected after
       exit and both packets are delivered, so the test fails on an egress
       that follows the change. The cover point
       ``phk_egress_decide_cover.cut_reserved_retired`` (a slot packet cut at
       discard entry retired when it becomes expected) also names the removed
       case.
     - major
     - The check of ``slot_at_discard`` must follow the new rule (the reserved
       packet delivered after its predecessor) in the same landing as the RTL,
       and the cover point must record a slot packet held at entry that is
       retired because its number became expected in discard. The tests are
       rewritten with the change, and the cover point
       ``held_at_entry_retired`` records a slot packet held at entry and
       retired in the same discard period.
     - egress ``slot_at_discard`` and ``slot_at_discard_mesh8``, rewritten
       with the change to expect both packets delivered, passing. Cover
       point ``phk_egress_decide_cover.held_at_entry_retired``, hit by
       ``slot_at_discard_retired`` among others
   * - T-6
     - The port leaves discard at the first packet boundary after the open
       frame has been ended, and the text does not say whether a slot write in
       progress is a packet that the boundary waits for. The sink of port 9
       of the 4x4 build has returned, and the 15 other sources each keep
       sending an open packet and a 48-flit reserved packet that overtakes
       it, so slot writes in discard overlap without a gap. Read as a cycle in
       which no packet is partly landed, the boundary need never come, and
       the port keeps retiring the packets of a sink that drains. Read as a
       boundary of the output, a slot write never holds the port. One slot
       write alone ends when its tail lands, because its flits travel in VCs
       it holds alone (step 3 of the store argument). A probe in the egress
       bench with the change found that slot writes do not hold the port, so
       the gap is in the text.
     - minor
     - The exit must be defined at the head decision. Heads decided from the
       cycle after exit see the port out of discard, packets decided in discard
       keep their fate and have their later flits dropped as they land, and a
       slot write in progress neither holds nor ends discard. Applied. The
       interface specification defines the exit by the state of the output and
       the ready queue, which is what the egress does, and says that packets
       still landing neither hold nor end discard.
     - a probe of this review in the egress bench with the change, not
       committed. Four 48-flit reserved packets were in their slots with
       their tails held upstream, and the port left discard one cycle after
       ``PORT_ENABLE`` was set again. Every packet of the six flows was then
       delivered in order. No committed test bounds the exit
   * - T-7
     - Step 6 of the argument that no state of the store blocks the packet it
       waits for still says that in discard every packet is retired from the
       landing buffers without store space. After the change a reserved
       packet that is not yet expected is written to its slot in discard, so
       the step is false as written, and the drain of the landing buffers in
       discard rests for those packets on step 1, which step 6 does not cite.
     - minor
     - Step 6 must say that in discard a packet that carries the expected
       number of its flow is retired at line rate without store space and a
       reserved packet that does not is written to its own slot (step 1). The
       conclusion then holds as before. Applied in step 6.
     - none, the fault is in the text
   * - T-8
     - The paragraph for the reference model delivers a packet not started at
       entry only if its number becomes expected after the port has left
       discard, and the reorder store rules retire a reserved packet whose
       number becomes expected while the port is in discard. In T-1 itself
       ``N`` becomes the expected number when ``N-1`` is retired in discard,
       and ``N`` reaches the egress after exit. Read as written, the paragraph
       retires ``N`` and the reorder store rules retire a reserved packet in
       the same place, while the discard rules deliver it because it reaches
       the egress after exit with the expected number. The moment meant is
       the later of the two events, which the text does not say. The
       paragraph is also written per entry.
       ``N+1`` of a flow from node 4 waits in its slot through a first
       discard period of port 9 and its predecessor arrives in a second one,
       so the paragraph predicts delivery against the first period, and both
       packets are retired in the second. A reserved packet with an error tail
       that lands in discard and becomes expected after exit is dropped where
       the paragraph predicts delivery.
     - major
     - Both passages must name the moment as the decision of the packet's head
       with the expected number or, for a slot packet, the slot check that
       appends it. A packet that is neither interrupted nor in the ready queue
       at entry is retired if the port is in discard at that moment and is
       otherwise handled as outside discard (delivered, or dropped by its error
       tail). Applied in the reorder store rules and the paragraph for the
       reference model.
     - ``top/dead_flows`` seed 106 on the shared-buffer router has the order
       of the first case and accepts ``N`` delivered, not yet run with the
       change. The egress tests of row T-1 do not retire the predecessor of
       ``N`` in discard. An egress test with two ``PORT_ENABLE`` low periods
       and the predecessor of a slot packet arriving in the second is not
       written
   * - T-9
     - Port 9 of the 4x4 build is in discard, and each of the 15 other sources
       lands a 48-flit reserved packet of class 1 ahead of its predecessor,
       which is then retired in discard. The interface specification charges
       a reserved head to its class when it is written to its slot, and the
       design description exempts only heads retired in discard, so by the
       text class 1 leaves discard with a debt of up to 720 flits for packets
       that were never sent. In a window that starts at exit with every class
       backlogged, class 1 would then receive up to about 720 flits less than
       its share. The floor subtracts only ``R_c``, the reserved packets not
       yet sequenced at the end of the window, and its other allowance is 140
       flits with the reset values when no packet is longer than 48 flits. A
       probe in the egress bench with the change found no shortfall, so the
       gap is in the text.
     - minor
     - The specification must say that a reserved packet retired without being
       sent leaves no charge on its class, either because a head written to its
       slot in discard is not charged or because the charge is returned at
       retirement, whichever the egress does. Applied in the class floors of
       the interface specification, which exempt heads decided in discard from
       the charge, as the egress does.
     - a probe of this review built on egress ``class_shares``, not
       committed. After the 15 packets of the case were retired, class 1
       received 337 of 1,818 flits in the 2,000 cycles from 20 cycles after
       exit, against 333 of 1,804 in the same run without them. Both runs
       carried about 0.9 flit per cycle, below the 0.95 that ``class_shares``
       checks, because the window starts so soon after the traffic. No
       committed test runs the class floor after a discard period
   * - R7-1
     - The fix of R6-1 sizes the level for a fair wait of 18,144 cycles, which
       holds only while one class has the whole port. Levels are compared
       within a class, and a class is served at its own share. When each of
       the 63 sources keeps a 288-flit head of every class waiting for the
       port, classes 1 to 3 receive 0.1875 flit per cycle each with the reset
       values and wait up to 18,144 / 0.1875 = 96,768 cycles, and class 0
       receives 0.4375 and waits up to 41,472. With ``C0_RATE`` 192 classes 1
       to 3 receive 0.0625 and wait up to 290,304 cycles, four wraps of the
       birth epoch. A head reaches 2047 after 32,752 cycles plus 32 for every
       hop, so with the reset values about two thirds of the class 1 heads of
       the hot spot tie at 2047. Only a front keeps 2047. A head that has
       waited 65,009 cycles plus 32 for every hop reads 0 on the next link it
       takes, stays at 0 for up to 32 epochs and then ranks as just arrived,
       so wherever
       the waiting heads reach back past one router the oldest are again
       ranked last. The age limitation bullet of the interface specification
       says this hot spot is covered.
     - major
     - A head that has reached 2047 must keep it at every later router, for
       example with a top bit in the flit and the side word that the output
       unit sets when the front level is 2047 and that forces level 2047 at
       the next input. Wider fields alone cannot cover the case, because the
       fair wait scales with ``K``, which is 1,024 for classes 1 to 3 with
       ``C0_RATE`` 255 and equal weights. The age limitation bullet must say
       that heads tie once they have waited 32,752 cycles whatever the share
       of their class, give the wait of up to 96,768 cycles of classes 1 to 3
       with the reset values, and drop the claim that the hot spot is
       covered.
     - applied with the stand-in birth, for every flit of a packet after
       R8-1, and with the arrival bits of the side word for flits that wait
       behind earlier packets in an escape VC after R8-2. Router
       ``tier_age_top_hold``, ``tier_age_top_next``, ``tier_age_top_body``
       and ``tier_age_top_escape`` pass. ``top8/bound_hotspot_mixed8`` runs this hot spot in all four
       classes and checks the progress bound only (longest wait 40,930
       cycles, within the bound), not the order of the heads
   * - R7-2
     - Condition 2 of the progress bound counts a packet that holds level 2047
       at a router input or on a link. A testbench that sees only the ports
       cannot observe this, although the specification offers the bound as a
       watchdog. In the case of R6-3 with the four classes of R7-1, ``Q``
       is in ``Y`` only if it reaches 2047 at a router before ``P`` leaves,
       which the ports do not show.
     - minor
     - The condition must be given in port terms. A packet whose first beat
       was presented at ``t_q`` can hold 2047 at cycle ``t`` only when
       ``floor(t/16) - floor(t_q/16)`` is at least 2047, which first happens
       at ``t_q + 32737``. Condition 2 can read "it is neither delivered nor
       retired at some cycle ``t >= t_q + 32737`` in which ``P`` is neither
       delivered nor retired", which counts every packet of the present
       condition and possibly a few more.
     - applied, the top-level progress check counts ``Y`` this way in every
       top-level test (``top/bound_hotspot`` and ``top/bound_hotspot_mixed``
       among them)
   * - R7-3
     - Condition 3 of the progress bound applies when ``P`` is still in the
       fabric at ``t_p + 65008``, and the specification does not say whether a
       packet that has been presented but not transferred is in the fabric.
       ``P`` is presented at ``t_p`` and its first beat is held by
       back-pressure, because an earlier frame of its source waits at
       admission, until ``t_in = t_p + 65100``. This needs a wait at
       admission that the case of R7-1 with ``C0_RATE`` 192 can give. The
       ingress stamps ``t_p``, so ``P`` enters on the local link with ``d``
       at 4,068 epochs or more, reads level 0 for up to 28 epochs and then
       ranks as just arrived. If condition 3 does not apply, ``Y`` leaves out
       every packet presented after ``t_p + 464`` that goes ahead of ``P``.
     - minor
     - Condition 3 must read "``P`` is neither delivered nor retired at
       ``t_p + 65008``", which also counts a ``P`` still held at its source.
     - applied in the specification, no test yet
   * - R7-4
     - In the proof of ``router.sby`` the local time jumps between two values
       16,384 cycles apart whose low four bits are 0, so the input unit never
       sees the last cycle of an epoch and never steps the count of a buffered
       front. A front keeps the count it had on arrival while the time
       changes, where before the change its level followed the time every
       cycle. No property of the proof reads a level, so no result changes,
       but the proof no longer explores a buffered front whose level changes
       against the levels of arriving heads.
     - minor
     - The formal description must say that the level of a buffered front is
       fixed in the proof, or the time must step by one cycle so that the
       epoch advances.
     - no test, ``tb_formal_sva`` drives a counting time and was not run
   * - R7-5
     - The gate-level bench of one 4x4 tile still declares its link flits as
       401 bits, while the flit is now 407 bits. The bench packs the flits of
       the four neighbours into one bus for the netlist port, so the flit
       fields of all four neighbours are misplaced and the top 24 bits of the
       port are undriven.
     - minor
     - The bench must take the flit width of the change (407 bits).
     - applied, ``make gate`` not yet run with the change
   * - R7-6
     - No router test keeps a head at a buffered front at level 2047.
       ``tier_age_long_wait`` sends heads at most 18,000 cycles old and
       ``tier_age_hot_spot`` holds them for about 7,000 cycles, so the stop of
       the front count at 2047, the hold of 2047 through the zero band and
       past the wrap, and the count of a band front stepping from 4,095 to 0
       were not exercised.
     - minor
     - Router test ``tier_age_top_hold`` is added. A class 1 head arrives 64,700
       cycles after its birth at level 2047 and waits at the front behind
       class 0 traffic until ``d`` is in the zero band (round 0) or has
       wrapped (round 1), and must leave before a class 1 head born 200
       cycles before it arrived, with the two heads on swapped inputs in the
       two rounds.
     - router ``tier_age_top_hold``, passing (the old head leaves at 4,080
       and 4,142 epochs after its birth). On a copy of the RTL whose front
       count does not stop at 2047 it fails on the input unit checker
       assertion ``side_front_level``, while ``tier_age_long_wait`` and
       ``tier_age_hot_spot`` pass there

   * - F-1
     - Port 9 of the 4x4 build holds a 12-flit in-order packet of flow 4/2 in
       descriptor 7 with 3 pages, and both copies of its table 2 word are lost
       when the reader takes it. The reader goes on with the first copy, which
       has two bits flipped. With the declared pages read as 35 it returns 35
       pages to the in-order region for the 3 it held, so the region count
       falls 32 pages below the pages in use and heads of other flows are
       taken for space that is not free. With the source read as 6
       the frame leaves with TUSER source 6, and for a slot packet the release
       message goes to source 6, which reports ``PROTOCOL``, while source 4
       keeps its reservation at port 9 until reset. A lost table 3 word gives
       a wrong first page or written count, so another packet's data can leave
       under this header with good check bits. The change leaves these
       outcomes not specified, which does not meet the issue, because they
       reach other flows.
     - major
     - A lost word of table 2 or 3 must retire its packet without reading its
       pages, counted in ``TX_DISCARDS`` and reported with the descriptor's
       table number. Its sequence number was acknowledged at the append, so
       the flow needs no fence. The slot descriptor of a source follows from
       its index, so only in-order descriptors need more. Their declared page
       count can be kept in the ready FIFO entry, or the port can be held in
       discard until the ready queue is empty, when no page of the in-order
       region is in use, and the region and descriptor pool then restored to
       their reset state.
     - applied. The packet is retired unread with its pages returned from a
       loss record kept in RAM with SECDED in one copy (declared pages of each
       in-order descriptor, first and last page of each descriptor), and a
       lost progress word walks its chain. A record word damaged in two bits
       when it is needed is not specified. Tests egress ``lost_static_*``,
       ``lost_progress_*`` and ``lost_landing_*``, top ``state_lost_static``
       and ``state_lost_progress``
   * - F-2
     - Flow 3 to 9, class 1, of the 8x8 build is fenced at node 3 after
       sequence number 40 was sent, while every other flow keeps running.
       The drain condition asks that every packet of the flow that took a
       number has been delivered or retired and acknowledged. Software cannot
       tell that the last number was 40, because the lost word was the only
       record, and a retired packet of the flow counts only in
       ``TX_DISCARDS`` of node 9, shared by every flow to that port. The only
       condition given in terms of the ports is that the whole fabric has been
       idle for 64 cycles, which never holds while other flows run, and no
       register shows it. Resetting one flow therefore needs every line card
       stopped.
     - major
     - The specification must give a condition that software can check for
       one flow while the others run. One that needs no new hardware is a
       wait after the flow is stopped at its source, taken from the progress
       bound, if a worst case can be given for the packets ahead of the last
       one (``Y``) and the stall events are read from ``STALL_EVENTS``.
       Otherwise each end needs a status bit per flow that shows no packet of
       the flow in flight. If stopping the whole fabric is meant, the procedure must say
       so and name the counter values that show the fabric has drained.
     - applied with a count of packets in flight per destination at the
       source, read as ``DRAINED``, the ``FLOW_FENCE`` command and the
       procedure of the Flow reset section (rows F-8 and F-10). Tests admit
       ``drain_*`` and ``reset_edge``, top ``state_drain_*``
   * - F-3
     - Port 9 decides a reserved head of flow 2/1 whose expected number is
       lost in the cycle in which it enters discard, or in which a landing,
       payload or store double-bit error is found. The egress reports
       ``PROTOCOL``, ``STALL`` and ``ECC_DOUBLE`` ahead of ``FLOW_FENCED``, so
       the start of the fence raises no event, and every later packet of 2/1
       raises ``EGRESS_DROP`` like any discard. Software sees no
       ``FLOW_FENCED`` at all and has no reason to reset the flow, which stays
       fenced. At the source a lost start is made good by the next dropped
       frame, which raises ``FLOW_FENCED`` without the start bit.
     - major
     - A packet retired at the egress because its flow is fenced must raise
       ``FLOW_FENCED`` without the start bit, as a dropped frame does at the
       source, so a lost start is repaired by the next packet. With the
       reporting of every kind per cycle on the write-back branch the start
       is reported as well, and ``FLOW_FENCED`` must be added to that set
       when the branches are merged.
     - egress ``fence_stall`` seed 1 decides the reserved head at 13 offsets
       around a stall event with ``STALL_LIMIT`` 40. In the one round where
       the fence start and the stall event fall in one cycle, no
       ``FLOW_FENCED`` event is raised and the later packet raises
       ``EGRESS_DROP``. Applied in part: every kind found in a cycle now sets
       its status bit, and the start of a fence is reported and captured
       ahead of every other kind of its cycle at its tile, so
       ``fence_stall`` now fails unless every round raises exactly one
       ``FLOW_FENCED`` start. A packet retired because its flow is fenced
       now raises ``FLOW_FENCED`` without the start bit, while the head that
       starts the fence still raises ``EGRESS_DROP`` beside the start. Tests
       egress ``fence``, ``fence_cases`` and ``fence_stall``, top
       ``state_fenced_report``
   * - F-4
     - At node 5 a head of flow 9/3 finds its sent word lost in the same cycle
       as an acknowledgement of flow 12/3 finds its acknowledged word lost.
       Both flows are fenced, and the frame of 9/3 is dropped, but the unit
       raises one ``FLOW_FENCED`` event with the detail of the head, so 12/3
       is fenced without a start report or its table number. It is named only
       when its next frame is dropped. The general rule of one event per unit
       and cycle allows this, but the interface specification promises a start
       report for every fence.
     - minor
     - Either say in the section on words lost in both copies that a start
       can be lost when two flows are fenced in one cycle, or hold the second
       start for a cycle and report it then.
     - admission ``fence_pair`` seed 1 reports 1 start for the two flows and
       then a drop report for 12/3. It prints the count and does not fail on
       it, because the specification allows one event per cycle. Applied:
       the second start is reported a cycle late, and a start is still lost
       when two pairs of starts fall in two consecutive cycles, as the
       specification states. ``fence_pair`` now fails unless the starts come
       in consecutive cycles
   * - F-5
     - Tables 0, 1 and 4 are kept in one RAM per reader, each with two
       copies and the same writes. The expected number of flow 2/1 lost in
       both copies of the selection RAM is still held in the check RAM, and
       the acknowledged counts lost in the acknowledgement RAM are still held
       in the head RAM, yet the flow is fenced and every later packet is
       dropped or retired until software resets it. The specification also
       describes each word as stored in two copies, so the condition for a
       fence is not stated in its own terms.
     - minor
     - State that a word is lost when both copies in the RAM of the reader
       are damaged. To keep the flow, a lost read can be taken again from the
       other reader's RAM, holding the head or acknowledgement for a cycle,
       and fence the flow only when that copy is lost as well. The sequence
       number is held only in the head RAM, so a lost table 0 word at a head
       still fences.
     - egress ``fence`` damages only the selection RAM of 2/1 and expects the
       fence. Applied in the specification only: a word is lost when both
       copies in its reader's RAM are damaged. The read from the other
       reader's RAM is not built, because a held acknowledgement or head would
       wait on traffic without a fixed bound
   * - F-6
     - Node 3 takes 100 frames, drops 2 at the ingress for ``DEST_RANGE`` and
       drops 5 at admission for a fenced flow. ``RX_PACKETS`` is 98,
       ``RX_DROPS`` 7 and counters 13 to 15 sum to 93, so the fenced drops
       are found only as the difference of ``RX_PACKETS`` and counters 13 to
       15, and ``RX_DROPS`` mixes frames that count in ``RX_PACKETS`` with
       frames that do not. The counter table still defines ``RX_PACKETS`` as
       packets that entered the mesh, which the 5 fenced frames never did.
     - minor
     - Define ``RX_PACKETS`` and ``RX_FLITS`` as packets and flits handed to
       admission, and state the fenced drops as ``RX_PACKETS`` less counters
       13 to 15 in both identities. A counter of its own for fenced drops is
       the alternative.
     - applied in the specification, ``top/state_lost_sent_head`` checks the
       counters of the fenced drops
   * - F-7
     - With the write-back branch merged, copy 0 of the acknowledged word of
       flow 12/2 has a double-bit error and its write-back waits for a free
       write cycle. Copy 1 is then damaged too. The next read sees both copies
       with double errors and reports the word lost, because the lost flag of
       the wrapper ignores a copy whose write-back is pending, and the flow is
       fenced although the pending write-back holds the good value. The two
       texts also disagree on counting. The write-back branch counts one fault
       once, but the change counts every read of a fenced flow's lost word
       (the admission ``fence`` test expects 4 counts for 2 lost words).
     - minor
     - A read of the word whose write-back is pending must take the held
       value, and report the word lost only when no good value exists. The
       merged text must say that a lost word counts at every read, or the
       reads of a fenced flow must be left unchecked.
     - applied. The read takes the held value and is not reported lost, and
       the specification says that a lost word counts at every read. Tests
       prim ``ram_ecc_scrub``, admit ``pending_lost``, top
       ``state_writeback_lost``
   * - F-8
     - In the 8x8 build node 9 fences flow 2/1 at a reserved head (table 4)
       in a cycle in which node 3 reports ``ECC_SINGLE``. The log captures
       the report of node 3, and ``IRQ_STATUS`` bit 16 is set. After the log
       is cleared, 2/1 is named only by ``FLOW_FENCED`` reports with detail
       0x0210 (source 2, class 1, no start bit) from its later retired
       packets. The start is also missed when the log still holds an
       earlier report, when the admission unit and the egress of one tile
       start fences in one cycle, and for the acknowledgement start that the
       admission unit drops. The reset procedure runs only after an event
       with the start bit, so software that follows it never resets 2/1, and
       every later packet of 2/1 is retired at node 9 until the fabric is
       reset.
     - major
     - The procedure must start from any ``FLOW_FENCED`` report, with or
       without the start bit. It must also say that the log holds one report,
       so software clears it after each capture to find further fenced
       flows, and clears it again after step 4 because the frames dropped by
       the fence of step 2 report the flow too.
     - applied in the Flow reset section of the interface specification,
       no test of a missed start yet
   * - F-9
     - Port 9 of the 4x4 build holds in-order packet 17 of flow 4/2 (12
       flits, 3 pages), and its table 3 word is lost when the reader takes
       it. The packet is retired with its pages, region share and
       descriptor, and ``TX_DISCARDS`` of node 9 balances the counters. Its
       only report is ``ECC_DOUBLE`` with detail 0x3B, which names neither
       the flow nor the packet and is captured only when no lower kind or
       lower node reports in the same cycle. The master port delivers packets
       16 and 18 of 4/2, and nothing tells the line card which flow has the
       gap, although source 4 and class 2 are in the intact table 2 word. For
       a slot packet whose table 2 word is lost, the source follows from the
       slot and the class from the slot table, which the release message
       already uses. Every other retirement names its flow.
     - minor
     - Raise ``EGRESS_DROP`` (``PORT_DISABLED`` at a disabled port) with the
       source and class whenever they are known, which covers a lost table 3
       word and every slot packet. For an in-order packet whose table 2 word
       is lost, the record in flops can keep the source and class as well,
       8 bits per descriptor or 512 flops in the 8x8 build.
     - not applied. The interface specification states that the
       retirement reports only ``ECC_DOUBLE``, so that the report does not
       depend on which word was lost, and no test checks a flow name
   * - F-10
     - Flow 3 to 9, class 1, of the 8x8 build is fenced. ``DRAINED`` has one
       bit per destination, so step 1 of the procedure also stops classes 0,
       2 and 3 from port 3 to port 9, which have no fault, until every packet
       that port 3 has sent to port 9 in any class has been appended or
       retired there, up to 255 ordered packets per class at a slow sink. The
       design description names this as the cost of a count per destination,
       but the interface specification says after the steps that every other
       flow of the fabric keeps running throughout, which does not hold for
       these three flows.
     - minor
     - The specification must say that the other classes from ``s`` to ``d``
       pause during the procedure. A bit per flow would avoid the pause. A
       flow holds at most 255 outstanding packets, so its count needs 8 bits,
       2,048 flops for the 256 flows of a node in the 8x8 build against the
       640 of the counts per destination (the design description reckons 10
       bits per flow).
     - applied in the Flow reset section of the interface specification,
       which now says that the other classes pause, no test yet
   * - F-11
     - Port 5 of the 4x4 egress bench holds open packet 5 of flow 2/1 (5
       flits) behind a stopped sink, with its tail flit still on the link,
       and both copies of its table 3 word are damaged. The sink is released
       and the writer sends the progress word of the tail in the cycle in
       which the reader takes the packet, so the table is written in the
       next cycle. The interface specification says that such a read finds
       nothing, so the packet would be delivered whole. The reader instead
       counts ``ECC_UNCORRECTED``, reports ``ECC_DOUBLE`` for table 3 and
       retires the packet, although the live progress word that it uses in
       that cycle holds the whole word. The design description states this
       retirement, so the two documents disagree.
     - minor
     - The reader should clear the lost flag and the error count of a
       progress read when a progress word of the packet arrives in the take
       cycle, and take the packet from that word as it does when the table
       word is good. Otherwise the specification must say that a table 3
       write in the cycle after the take does not hide a lost word.
     - egress ``lost_landing_progress`` seed 1 fails in 2 of 24 rounds, and
       ``lost_landing_progress_mesh8`` seed 6, ``lost_landing_progress_slot``
       seed 7 and ``lost_landing_progress_slot_mesh8`` seed 9 in 1 of 24
       each on the change as reviewed. Applied in the RTL (a progress word
       of the take cycle replaces the table 3 read), and all four pass

   * - R8-1
     - The stand-in is given to heads only. Body and tail flits keep their
       charged birth, and the switch ranks them by it, because up to two
       packets of a class share an output port (one per output VC) and the
       switch chooses between their flits by level every cycle. The 288-flit
       class 1 packet of the hot spot, whose head the text above follows over
       three routers, leaves its second router at epoch 5,000 after
       presentation. Its head reads 2047 at the third
       router, but its body reads about 900 at every router it still
       occupies. At the router where its head leaves at 2047 with ``d`` in the
       zero band, the body reads 0. A packet of the class that has waited
       more than 14,400 cycles, presented up to 65,600 cycles later, then
       takes every flit slot of the class on the other output VC until its
       tail, and so does the next packet on that VC, until the count of the
       body climbs back to 2047, which takes up to 32,752 cycles at each
       router. The interface specification ranks heads only and does not say
       how body flits rank.
     - major
     - Every flit of a packet must rank at the level its head had. The input
       unit can keep the front count at 2047 when a body or tail flit moves to
       the front behind a flit of its packet that was at 2047, and the output
       unit can then send the stand-in with every flit granted at 2047. This
       needs only the count and the tail bit that the input unit already
       has. The specification must give the level of body and tail flits,
       and the checker assertion ``side_front_level``, which drops its hold
       when a flit is sent, and the bench scoreboard must follow.
     - fixed as proposed, with no new flop. The input unit sets the front
       count to 2047 behind a flit that leaves at 2047 and holds it there
       until the tail, the output unit sends the stand-in with every flit
       granted at 2047, and ``side_front_level`` and the bench scoreboard
       follow. Router ``tier_age_top_body`` (an 8-flit class 1 packet that
       arrives 64,700 cycles after its birth, behind the zero band in round
       0 and the wrap in round 1) now passes. Its first body flit reads 2047
       at the front in both rounds and no flit of the younger packet leaves
       inside it. The ``progress`` and ``order`` tasks of ``router.sby`` pass
       at depths 12 and 11, and ``make synth BLOCK=router`` gives 108,105
       cells, 6,955 flops and +196 ps of worst setup slack at WC
   * - R8-2
     - A stand-in keeps 2047 only if the head reaches its next VC front
       within 2,017 epochs (32,272 cycles). An adaptive VC takes a head only
       when it is empty, so the head is at the front on arrival, but an
       escape VC takes it behind the flits of earlier packets, and ordered
       packets use escape VCs only. Take the hot spot of R7-1 with the reset
       values, where class 1 heads wait up to 96,768 cycles, and a source
       that also sends 20-flit ordered packets of class 1. Its packet ``P``
       leaves its front at router A at 2047 and queues in the escape VC of
       router B behind the last 4 flits of the packet before it, whose head
       and first 15 body flits wait in router C. If that head waits 2,100
       epochs (33,600 cycles) at the front of C, ``P`` reaches the front of B
       at ``d`` = 4,147, reads 51 and ranks below every head of its class
       that has waited more than 816 cycles, until its count is back at 2047
       1,996 epochs later. A wait of 2,017 to 2,048 epochs leaves it at 0.
       This is the case of R7-1 again, for ordered packets and for short open
       packets on escape VCs. A 288-flit packet ahead cannot cause it, because its
       last flits stay many routers behind its head. The age limitation
       bullet names such a wait but not that this hot spot gives it.
     - major
     - A top flag must travel with the head in the flit and the side word and
       stay in the two birth registers behind each front, so that a head that
       has left a front at 2047 reads 2047 at every later front. The flit
       would be 408 bits and the side word 38, which still fits its macro,
       and each of the 80 birth registers of the router gains a flop, about
       7,035 flops against 7,000, so flops must be saved elsewhere. Otherwise the age limitation bullet
       must give this case with its numbers, and R7-1 stays open for heads on
       escape VCs.
     - fixed in another form, with no flag in the flit. The link level already
       tells the receiving input unit that a flit arrives at 2047, so the side
       word gains ``arrived_top`` (level 2047) and ``arrived_high`` (1024 or
       more) and is 39 bits, within its 64-bit ``fakeregfile_128x64``
       macro. The two registers behind
       each VC front keep an epoch count that stops at 2047 in place of the
       birth, as the front already did, so no flag is needed there. A flit read
       back from the side RAM takes 2047 with ``arrived_top``, and with
       ``arrived_high`` when its birth reads below 1024 or in the band. The new
       flops are the two bits in each input port's register for the forwarded
       arriving side fields, 10 per router. A flit that arrives below 2047
       still misreads when its age has reached 4,064 epochs, or 5,120 after
       an arrival at 1024 or more, by the first cycle in which it is two
       places behind its front (R9-3), which takes a wait of more than 48,640
       cycles three or more places behind its front. The age limitation
       bullet and Classes and arbitration give these figures. Router
       ``tier_age_top_escape`` now releases the head after the blocker, checks
       that it arrives at level 2047 with the stand-in of its own link cycle,
       and checks its front level and its order against a class 1 head of the
       east port. It passes four rounds (waits of 2,030 and 2,100 epochs behind
       4 flits and 2,100 behind 2 flits at 2047, and 3,000 epochs behind 4
       flits after an arrival at 1500), reading 2047 against 377 to 1,315, and
       fails all four on the RTL before the change, where the head reads 0, 55,
       55 and 408 and leaves 4 cycles after the younger head. The checker
       assertion ``side_front_level`` compares every buffered front with an age
       count that neither stops nor wraps, within the limits above, and fails
       in round 0 on the RTL before the change. All 44 router tests pass, and
       so do all ten tasks of ``router.sby``: ``progress`` and ``routes`` at
       depth 12, ``links`` at 13, ``order``, ``deep_links`` and
       ``deep_packets`` at 11, ``framing`` and ``packets`` at 10, ``cover``
       with all 15 covers by step 7, and ``deep_cover`` with its three covers
       at steps 6, 7 and 10. Twelve tests of the 4x4 top level pass:
       ``bound_weighted``, ``bound_weighted_held``, ``bound_weighted_class3``,
       ``bound_hotspot``, ``bound_hotspot_mixed``, ``bound_hotspot_long``,
       ``hotspot_far``, ``hotspot_class0``, ``hotspot_seed1``,
       ``random_seed1``, ``truncated_wormhole`` and ``store_full_escape``. In
       ``bound_weighted`` 10 of the 26 class 1 packets wait past the zero band,
       no packet has a later packet of its path ahead, and the closest comes to
       0.171 of its bound. ``make synth BLOCK=router`` gives 109,721 cells with
       the 40 macros, 6,965 flops and +170 ps of worst setup slack at WC, from
       ``in_flit[1974]`` to the output 1 arbiter ``pointer_q`` (44 cells), with
       the output VC credits next at +180 ps. The flops and every group meet
       their budgets, and the cells are 19,721 over the 90,000 of theirs. The
       run of R8-1 gave 108,105 cells, 6,955 flops and +196 ps, so the change
       adds 1,616 cells and the 10 flops and costs 26 ps in the worst group.
       Hold is -145 ps at both corners from ``in_vc[0]`` into a buffer macro
       ``waddr_in``, as in the runs before. The other 44 top-level tests, the
       8x8 suite and the gate-level check were not run on this change
   * - R8-3
     - Classes and arbitration says that a stand-in head that has not reached
       the front of its VC within 2,017 epochs reads 0 from then on. It reads
       0 only while ``d`` is from 4,064 to 4,095, at most 32 epochs, and then
       ranks as if it had waited ``d - 4096`` epochs. The age limitation
       bullet names a wait behind the body of an earlier packet, but in an
       escape VC a head also waits behind whole earlier packets, up to 16
       one-flit ordered packets.
     - minor
     - Say that such a head reads 0 while ``d`` is in the top 32 epochs and
       afterwards ranks as if it had waited ``d - 4096`` epochs, and say in
       the bullet that the wait can be behind any earlier packets in an
       escape VC.
     - Classes and arbitration and the age limitation bullet are corrected
       as proposed. After R8-2 a head that arrives with the stand-in reads
       2047 at its front however long it waits, and the text applies only to
       flits that arrive below 2047 (R9-3). Router ``tier_age_top_escape``
       checks the front level and reads 2047 in all four rounds, passing
   * - R8-4
     - At one input port a class 1 head at level 2047 is granted east and a
       young head of any class is granted north in the same iteration. The
       input port accepts one grant per iteration by round robin over its
       eight VCs (``phk_switch_accept``), whatever their class or level, so
       the young head can go first, and the top head can lose up to 7 such
       contests in a row. The interface specification gives the choice of
       each output port in four tiers but not the choice at an input port,
       where two grants meet on one resource.
     - minor
     - State in Classes and arbitration that an input port takes one of its
       granted VCs per iteration by round robin over its eight VCs, whatever
       their class or level.
     - stated in Classes and arbitration. No test yet
   * - R8-5
     - The design description still says that each output unit adds
       ``AGE_HOP`` epochs to the birth epoch of every flit it sends, lists the
       side word birth as the birth epoch and does not mention the top flag
       that goes with a grant to the output slot. The README still gives
       R7-1 as not applied and says that a head that has waited 65,008 cycles
       reads level 0 on the next link it takes, and the last column of row
       R7-1 still reads "not applied in the RTL".
     - minor
     - Update the input and output unit parts of the design description, the
       age bullet of the README and the last column of R7-1 to the change.
     - updated, with the body flit hold of R8-1. Documents only, no test
   * - R9-1
     - The change removes ``tier_age_top_escape`` from the known failures and
       restates the age rules, but row R8-2 still reads "not fixed" with the
       test failing, row R7-1 still calls the case open for heads on escape
       VCs, row R8-3 still says the test does not check the level, and the
       README still gives the test as failing, the fix as too large for 7,000
       flops and the stand-in head as reading 0 after 2,017 epochs away from
       a front. On the change the test passes, and the head reads 2047 in all
       four rounds against 377, 378, 377 and 1,315 for the younger head.
     - minor
     - The last columns of R7-1, R8-2 and R8-3 and the two README bullets must
       give the change and its result. Not fixed here, because those texts
       belong to the change.
     - fixed. R7-1, R8-2 and R8-3 give the change and its result, the README
       bullet that gave the test as failing is removed, and the age bullet
       gives the side RAM limit in place of the 2,017-epoch wait. Router
       ``tier_age_top_escape`` passes, with 2047 at the front in all four
       rounds against 377, 378, 377 and 1,315 for the younger head
   * - R9-2
     - The design description says that the 39-bit side word still fits one
       46-bit register file macro. The RAM wrapper takes the macro with the
       smallest total area, and 128 words need four ``fakeregfile_32x46``
       (328 um2) or one ``fakeregfile_128x64`` (275 um2). The synthesis
       results already list one ``fakeregfile_128x64`` per input port for the
       side RAM, so the word is held in a 64-bit macro with 25 bits spare.
     - minor
     - Name the 128-word, 64-bit macro. Not fixed here, the text belongs to
       the change.
     - fixed in the design description and in R8-2, which name one
       ``fakeregfile_128x64`` per input port with 25 bits unused. Documents
       only, no test
   * - R9-3
     - Classes and arbitration and the age limitation bullet say that a flit
       that arrived below 2047 misreads when it is still three or more places
       behind its front when its age reaches the limit. The count is taken
       from the birth when the side RAM data arrives, for the cycle after it,
       and the RAM is read a cycle after the grant of the flit three places
       ahead or in the cycle of that grant. A head that arrives at level 1023
       three places back and is two places back from 2 or 1 cycles before the
       cycle in which its age reaches 4,064 epochs reads 0 at its front, where
       the interface specification gives 2047. From 3 cycles before it reads
       2047, and from the limit cycle on it reads 0, as specified. The design
       description states the rule by the cycle the flit leaves the side RAM,
       which is what the RTL does.
     - minor
     - The interface specification must state the limit at the side RAM read,
       for example as an age reached within 2 cycles after the flit moves to
       two places behind its front. Not fixed here, the text belongs to the
       change.
     - fixed in the RTL, so that the interface specification holds as it
       stood, and its text now states the limit by the first cycle two places
       behind the front. The input unit records whether each side RAM read
       came from the first iteration (``side_late_q``). When an epoch step
       falls between that cycle and the cycle for which the count is taken,
       a count from the birth that has just left 2047 (4,064, or a wrapped
       1,024 with ``arrived_high``) is set to 2047. Router
       ``tier_age_escape_boundary`` passes, reading 2047 when the head moves
       40, 3, 2 and 1 cycles before the limit and 0 in the limit cycle and
       the one after, and is no longer a known failure. The new router test
       ``tier_age_escape_boundary_high`` does the same for a head that arrives
       at 1024, reading 2047 at 40, 2 and 1 cycles before its 5,120-epoch
       limit and 1,027 in the limit cycle and the one after. On a copy with
       the RTL before the fix it fails in round 1. All 50 router tests pass,
       and the ``progress`` (depth 12) and ``order`` (depth 11) tasks of
       ``router.sby`` pass. ``make synth
       BLOCK=router`` gives 108,058 cells with the 40 macros, 6,930 flops and
       +214 ps of worst setup slack at WC (a link header bit into an output 2
       arbiter pointer), and hold is -145 ps at both corners into a buffer
       macro ``waddr_in`` as before. The change adds 5 flops (one per input
       port) to the 6,925 of the run before it, which also held the arbiter
       reset change of the switch allocator and gave 107,733 cells.
   * - R9-4
     - The checker assertion ``side_front_level`` drops its check for every
       flit that arrived below 2047 once the flit is 4,064 epochs old (5,120
       from 1024), wherever the flit waited. A flit that passed its limit in
       the side registers must still read 2047, and one that left the side
       RAM past its limit must read the level its birth gives, and the
       assertion checks neither, so a count that wraps in the registers or a
       wrong misread level would not be reported.
     - minor
     - The checker should mark the flits whose side word is read past the
       limit and check the others at 2047 and those at the level of the
       birth rule. Not fixed here, the checker belongs to the change.
     - fixed as proposed. Every cycle the checker marks the flit three places
       behind each front when its age for the next cycle has reached its
       limit, and ``side_front_level`` now checks every buffered front, a
       marked flit at the level of its age less 4,096 epochs and every other
       at its age, both stopping at 2047. ``tier_age_escape_limit`` (1023
       with 3,000 and 3,060 epochs behind 4 flits, 3,100 behind 2 and 3)
       reads 2047, 0, 2047 and 30, and ``tier_age_escape_limit_high`` (1024
       with 3,100, 2046 with 3,000 and 3,100 behind 4) reads 2047, 2047 and
       1,053, all passing with the assertion. On copies that are not
       committed the assertion fails where the old one did not: with a
       misread count put at 0 in place of its value in the top 32 epochs
       (``tier_age_escape_limit`` round 1), and with the RTL before the fix
       of R9-3 (``tier_age_escape_boundary`` round 2). It also fails in round
       0 of ``tier_age_escape_place`` with side register counts that do not
       stop at 2047
   * - R9-5
     - A head whose own birth is 4,063 epochs old in the last cycle of an
       epoch reads 2047 on the link and would read 0 a cycle later. On the RTL
       before the change its front count was taken from the birth, so such a
       head read 0 at the front of an empty VC and 971 after 1,000 epochs
       there, against the rule that a head keeps 2047 at its front. The side
       RAM path and the side registers gave the same.
     - major
     - Fixed by the change, because ``arrived_top`` holds 2047 on every path.
     - router ``tier_age_top_edge`` (0 to 4 places behind, 1,000 epochs),
       passing on the change and after the fix of R9-3 with 2047 in every
       round. On a copy with the RTL before the change it fails with 971 in
       every round
   * - E-1
     - Found by tracing a failure of the top-level test ``drain_deep`` (seed
       134), not by a review. Flow 3 to 12 of the 4x4 build with
       ``STALL_LIMIT`` at 0 and the sink stopped sends 105 one-beat frames in
       the four classes. Bit 12 of ``DRAINED`` of node 3 reads 1 after 36
       single-frame steps with 69 frames undelivered, and two reserved packets
       are sent before any frame is taken. The interface specification counted
       at most 65 undelivered packets past the decision stage and returned a
       reservation only after delivery, without saying where delivery falls.
     - minor
     - The RTL is kept and the specification is corrected. The reader frees
       the descriptor or slot and queues the release when it reads the last
       flit from the store, and the output stage behind it holds at most 5
       beats (4 in the beat queue with the read in flight, 1 in the output
       register). This meets the requirement that no state of the store
       blocks the packet it waits for, because the freed space is in the
       store and the output stage drains at the sink. The interface
       specification now defines delivery for descriptors, slots and releases
       as that read (End-to-end ordering, Acknowledgements) and bounds the
       packets of a flow not yet taken at the port at 70, and 326 (198 in the
       4x4 build) in the fabric (Sequence number range). The 69 frames match 64
       descriptors and 5 beats, which no probe has confirmed.
     - top ``drain_deep``, which still fails as above (69 undelivered after
       36 steps, read 1) because it checks against 65, and stays a known
       failure. ``drain_deep_relaxed`` allows 73, above the corrected bound,
       and passes (93 s, the bit read 1 at 64 undelivered in all four stages).
       No test reads the bit at exactly 70
   * - S-1
     - The routers read ``cfg.fair_on`` to turn on the escape bound, and the
       design description says that the register block sets it when both
       fields of ``FAIR`` are non-zero. No unit drives it. The register block
       fans out ``fair_period`` and ``fair_window`` to every tile but not
       ``fair_on``, and the tile loads its configuration register from the
       register block every cycle after reset, so the bit keeps whatever an
       undriven bit holds. With zero initial values every router sends
       leading births on escape VCs unclamped, although ``FAIR`` resets with
       the rule on. With the random initial values of the test runner each
       tile gets its own constant, so some routers clamp and others do not,
       whatever ``FAIR`` holds. A router bench that sets the bit in its own
       configuration does not see this, and neither Verilator lint nor the
       Yosys check reports it.
     - major
     - Fixed as proposed. The register block drives ``fair_on`` from both
       fields for every tile, and the tile resets it from the reset values
       of the fields.
     - ``tb_csr_fair_on`` passes on the fix (a standalone bench run by
       hand, not by the test runner), and top-level ``reset_config`` checks
       the bit of every tile through a reset with the rule off beforehand
   * - S-2
     - The stamp counts from the send cycle, so a head presented while the
       head before it waits at admission loses its own wait. When ``s`` is
       not 0 the stamp ``t_s + floor(s/16)`` equals the send cycle of the
       previous head plus its lead after the charge, whatever ``t_p`` was. In
       the 4x4 admission unit of node 5 with ``PERIOD`` 48 and ``WINDOW`` 64,
       a 16-flit class 1 frame takes every credit of the class 1 adaptive VC,
       a one-flit class 1 frame waits for a credit and a one-flit class 2
       frame is presented behind it at cycle 20 (epoch 1). After 3,000
       cycles one credit returns. The class 1 head leaves at cycle 3,023 with
       ``s`` 0 and birth epoch 1, and the class 2 head leaves a cycle later
       with ``s`` 48 and birth epoch 189, 188 epochs after its presentation.
       With the rule off it is stamped with epoch 1. The source sent 18 flits
       in 3,000 cycles against a share of 1,000, yet its frame is ranked
       below every packet presented in the 3,000 cycles after it that has
       taken as many hops. The same falls on every source whose heads wait at
       admission, for the credits of a busy first router or for a
       reservation. It also breaks condition 1 of the restated progress
       bound. ``P`` can be stamped later than ``t_p + 16*WINDOW`` by the time
       from ``t_p`` to the send of the head before it, which credit waits
       and rule 4 of the admission modes leave unbounded, so packets
       presented after ``t_p + 16 + 32*D + 16*WINDOW`` can rank above ``P``
       without being counted in ``Y``. Because the ingress queue holds four
       beats, a frame can be presented before the head ahead of it is sent
       even without a wait. With ``L`` at the window and ``t_p`` in the last
       cycle of an epoch, ``P`` is then stamped ``WINDOW + 1`` epochs after
       ``t_p``, and after 14 hops it ties with a local packet presented at
       ``t_p + 16 + 32*D + 16*WINDOW``.
     - major
     - Fixed as proposed. The admission unit and the specification stamp
       bits [15:4] of ``t_p + floor(s/16)``, and the admission checker
       asserts that bound at every head.
     - ``tb_admit_fair_hold`` passes on the fix (standalone, run by hand),
       the admission checker in every bench that holds the unit, and top-
       level ``fair_saturate_alone`` and ``fair_below_share``
   * - S-3
     - The stamp is specified three ways that disagree. The formula
       ``max(t_p, t_s + floor(s/16))`` gives ``t_s`` for a head that waited
       with ``s`` 0, while the text and the RTL give ``t_p``. The RTL gives
       ``t_s`` for ``s`` from 1 to 15, so a charge of 1/16 cycle moves the
       birth of a held head by its whole wait. The formula compares modulo
       2^16, and the RTL does not compare at all. In the case of S-2 with a
       hold of 40,000 cycles, ``t_s + 3 - t_p`` is 40,006, more than half
       the range, so the formula takes ``t_p`` and the head enters at level
       2047, while the RTL stamps ``t_s + 3`` and the head enters at level 0.
       The admission checker models the RTL, so only a model written from
       the specification would see the difference.
     - minor
     - Removed by the fix of S-2, which has no comparison.
     - the admission checker stamp assertion. A hold over 32,768 cycles is
       not tested
   * - S-4
     - Condition 3 of the progress bound must apply once ``P`` can read 0 or
       a wrapped level. A lead only moves a birth later, so a ``P`` without
       one sets the earliest time. ``P`` is presented at ``t_p``, held at
       admission for 63,500 cycles (a wait that the hot spot of R7-3 gives),
       and sent with ``s`` 0 because ``L`` fell to 0 during the wait. It is
       stamped ``t_p`` and enters its first router at level 0. Such a ``P``
       can read 0 as early as ``t_p + 63,473``. The restatement ``63,472 + 16*WINDOW`` starts
       condition 3 at ``t_p + 64,496`` with ``WINDOW`` 64, so for 1,023
       cycles packets to its destination presented after ``t_p + 1,488`` go
       ahead of ``P`` and are not in ``Y``. The specification still gives
       65,008, which the wider band already breaks by 1,535 cycles, and the
       top-level scoreboard uses the restatement.
     - minor
     - Fixed. Condition 3 reads ``t_p + 63472`` whatever ``WINDOW``, and
       the top-level scoreboard, the reference model and the bound tests
       use 63,472.
     - the progress bound checker of the top-level scoreboard in every top-
       level test
   * - S-5
     - The specification says that a clamped packet is never ranked younger
       than a packet presented from its source in the cycle it is sent. A
       packet ``Y`` presented at the source in the link cycle of the
       clamped packet ``X`` (epoch ``e``) carries ``e + AGE_HOP*h`` after
       ``h`` hops, and ``X`` carries the bound ``e + 1 + AGE_HOP*h``, so
       ``X`` reads one level below ``Y`` wherever both are below the top.
       Bits [15:4] of the link cycle already give ``e``, and the RTL adds one
       more epoch.
     - minor
     - Fixed. The bound is ``e + AGE_HOP*h``.
     - router ``escape_clamp``, whose model takes the bound from the
       specification, with the rule off and on
   * - S-6
     - The specification says that without a lead the bound never applies.
       It applies to a flit that misread in the side RAM (R9-3) and is sent
       from a front count of 3,968 up to ``4094 - 2*(h - 1)`` epochs, because
       its charged birth then falls 1 to 128 epochs after the bound modulo
       4096. With the rule on it is sent with the bound and level 0 and then
       ranks as just presented. With the rule off a flit sent from a count of
       3,968 or 3,969 reads 2047 on the link, because the link level takes
       the hop charge off the clock, and keeps 2047 from then on with
       ``arrived_top``. The rule therefore turns a packet that regains the
       top level into one ranked as new.
     - minor
     - Fixed. The bound replaces a charged birth only 1 to 64 epochs after
       it, and the specification says so. A misread flit sent from a count
       of 4,032 or more still meets the bound with the rule on.
     - router ``escape_clamp`` and the output unit checker assertion
       ``escape_birth_bound``. The misread case is not yet written
   * - S-7
     - The bound removes only the part of a lead that is ahead of the clock.
       In the 8x8 build a packet ``A`` from a saturating source is stamped
       64 epochs after its send and waits 640 cycles on adaptive VCs before
       it takes an escape VC at its third hop. Its charged birth is 70
       epochs after its send epoch and the bound 47, so it leaves with 47,
       41 epochs younger than with the rule off. After a wait of 2,000
       cycles the bound is 132 and ``A`` leaves unclamped with the whole
       lead. A packet ``B`` of a source below its share queued behind ``A``
       in that escape VC waits while ``A`` loses every contest to heads up to
       64 epochs younger than ``A`` really is. Source fair share gives this
       cost to other sources as the reason for the bound.
     - minor
     - Stated in Source fair share. Carrying the lead in the flit is not
       built.
     - none
   * - S-8
     - ``FAIR`` written under traffic. The charge of a head is taken from
       ``PERIOD`` when the head enters the admission stage, not in its send
       cycle, so a head held across a write of ``PERIOD`` from 48 to 4,095
       is charged 48 per flit. Turning the rule off does not recall births
       already stamped. They lead by up to 64 epochs and cross escape VCs
       unclamped, so the statement that the links then carry bit for bit what
       they carry without the rule holds only after every packet stamped
       before the write has left. ``WINDOW`` written lower leaves births led
       by the old window, beyond ``WINDOW + 2*D + 1`` for the new one.
       Reset and configuration does not say when a ``FAIR`` write applies.
     - minor
     - Stated in Source fair share, with the charge taken from the
       ``PERIOD`` of the cycle the head enters the admission stage and
       births stamped before a write keeping their lead.
     - not yet written. ``top/random_modes_*`` change other registers under
       traffic, not ``FAIR``
   * - S-9
     - The register map lists neither ``FAIR`` (0x0040) nor ``VERSION``
       (0x003C, 0x00010000), which the register block decodes. ``FAIR``
       resets to 0x00200030 (``PERIOD`` 48, ``WINDOW`` 32), so the rule is on
       after reset, while the results in the README were measured without
       it.
     - minor
     - Both registers are in the register map and the C header. ``FAIR``
       resets to 0x00200028 with the rule on, and the 8x8 ``fairness8``,
       ``throughput8``, ``hotspot_far8`` and ``latency8`` figures were
       measured again with it. Other README figures were not measured
       again.
     - register bench ``directed`` (reset values, strobes, reserved bits)
   * - S-10
     - With both halves of the change merged, the router reads
       ``cfg.fair_on`` but not ``fair_period`` or ``fair_window``, which are
       missing from its sink of unused configuration bits. Verilator
       ``-Wall`` reports ``UNUSEDSIGNAL`` for ``cfg`` bits [35:17] of
       ``phk_router``, so ``make lint`` fails.
     - minor
     - Fixed. The router sinks both fields.
     - ``make lint``, first step, clean on the fix
   * - S-11
     - The wider band is not carried through every document. Condition 3 of
       the progress bound still gives 65,008 cycles, and the age bullet of the
       README still gives 4,064 epochs, 48,640 cycles, 32 epochs in the band
       and 65,008 cycles. The verification plan gives the zero band at
       65,008 cycles, and the top-level reference model still counts 65,008.
     - minor
     - Fixed in the README, the interface specification, the verification
       plan, the reference model and the bound tests. The rows of earlier
       review rounds keep the figures of their time.
     - documents and the model only, no test
   * - M-1
     - In the 4x4 build with ``STALL_LIMIT`` 4096, sink 3 holds TREADY low
       from reset and port 0 sends 140 one-flit class 1 frames to port 3 at
       line rate. 64 of them take descriptors, 5 sit in the output stage and
       the rest fill the class 1 escape VCs of landing buffer 3 and routers
       3, 2 and 1 and put about 6 in the local escape VC of router 0. From
       cycle 400 port 0 sends a one-flit class 1 frame to port 1 every 64
       cycles. Before the idle condition each of them went open on the free
       adaptive VC and arrived in about 10 cycles. With it the second and
       later ones go ordered and queue behind the port 3 packets until port 3
       enters discard, about 3,700 cycles later, and TREADY of port 0 holds
       every frame of the source for that time. The known limitation then
       covers every flow that sent a head in its current or previous idle
       period, the common shape of moderate traffic.
     - major
     - Fixed by the second proposal. While the escape VC of a class on the
       local link has held flits for 64 cycles without a credit back, every
       flow of the class counts as idle, so a flow with nothing outstanding
       goes open on the adaptive VC (Flows and admission modes). The known
       limitation now names the flows that still wait, those with packets on
       the stalled escape VCs and those that are not idle while the stall
       holds escape VCs beyond their source's router only.
     - top ``escape_stall_open``, the case above, passes with all 51 frames
       to port 1 delivered by cycle 3,612, the worst 12 cycles after it was
       handed to the driver, and port 3 in discard from cycle 4,113. On the
       RTL before the fix the second frame to port 1 is still not delivered
       when port 3 enters discard. ``escape_stall_open_spaced`` sends the
       port 1 frames 300 cycles apart and passes before and after the fix
       (worst 12 cycles). Admission ``escape_stall`` decides a flow 63 and
       64 cycles into a stall, also after a credit, and in another class. It
       fails on the RTL before the fix with the flow sent ordered at 64
       cycles
   * - M-2
     - The idle period of 128 cycles does not scale to the 8x8 build. A lone
       8x8 source sending one-flit class 1 frames to 63 uniform destinations
       at line rate sends a head of a flow every 63 cycles on average with
       geometric gaps, so many heads find their flow idle, and each restarts
       with an open packet, a reserved one and a wait. The review's model
       gives 0.74 flit per cycle from corner node 0 and 0.92 from node 27,
       against 0.99 and 0.995 with a period of 512 cycles.
     - minor
     - Fixed by the first proposal. The idle period is 8 cycles per node,
       128 cycles in the 4x4 build and 512 in the 8x8 build, aligned on
       ``now``. The design description estimates that about 18% of the
       heads that find nothing outstanding at 8x8 saturation are then sent
       ordered, against 5% before. Neither figure is measured.
     - the lone-source test in the 8x8 bench from node 0 (seed 311), run
       once and not listed: 0.837 flit per cycle for 1-flit frames to
       uniform destinations, below 0.90 because each phase of 1,200 flits
       starts with all 63 flows idle, 1.000 and 0.960 for 2- and 4-flit
       frames, 0.980 to its own port and 0.969 to 1.000 in bursts. With the
       period of 128 cycles the same run gives 0.492, 0.766 and 0.889 for
       1-, 2- and 4-flit frames, 0.987 to its own port and 0.947 to 0.984 in
       bursts. ``throughput8`` and ``fairness8`` were not run again on the
       change, and no 8x8 run measures the steady state of the review's case
   * - M-3
     - The specification does not say where the record of heads sent is
       kept, how it is protected or what ``rst_n`` does to it. A flow reset
       leaves it as it is, which rules out table 0, yet State tables says
       that every per-flow word of the admission unit is a SECDED word in two
       copies and has no row for the record. Whether a flow is idle in the
       first cycle after ``rst_n``, or 65,536 cycles after its last head, is
       not stated either. None of this can reorder a flow, but it decides
       ``OPEN_SENT`` and ``ORDERED_SENT`` in a directed test.
     - minor
     - Fixed. Flows and admission modes says that ``rst_n`` makes every flow
       idle, that the record is held in flops outside the state tables
       without a code, that an error in it can change only whether a packet
       with nothing outstanding is sent open or ordered, and that the wrap of
       ``now`` falls on a period boundary. The record is two bit vectors
       cleared at period boundaries and keeps no stamp.
     - admission ``idle_period`` (a flow reset keeps the head sent before it,
       and ``rst_n`` clears every period). The 4x4 counter test that the
       review proposed is not written
   * - M-4
     - Sequence number range said that the outstanding packets of a flow are
       at most one open and one reserved packet, or at most 255 ordered
       packets. Rule 3 does not look at ordered packets, so when rule 2 fails
       only on the cap a packet with a free reservation is sent reserved, and
       256 are outstanding. This was there before the change.
     - minor
     - Reworded as proposed, with the reserved packet counted once in the
       sum. The sum is 255 ordered packets (the cap, below the 256 places of
       the 8x8 path) or 128 in the 4x4 build, the reserved packet, 64 with
       in-order descriptors and 5 in the output stage, so the bound is 325
       packets of a flow in the 8x8 build (326 before, which counted 256
       places and the slot) and 198 in the 4x4 build.
     - admission ``ordered_limit_seed1``, whose model sends a packet reserved
       when only the cap fails (14 reserved of 1,500). No test holds 255
       ordered packets and a reserved one in the fabric
   * - H-1
     - In the 4x4 build port 5 sends 1-flit class 1 frames back to back in
       one flow to port 9, one hop away. The share of 12 pages holds 6
       packets, and an acknowledgement comes back about 15 cycles after its
       head, so the seventh head asks for 2 pages. While the request is
       outstanding every acknowledgement gives back ``min(lease, free)``, so
       the pages it frees go to the pool and not to the waiting head, and
       once the grant has arrived the lease is again only the need of one
       head. The lease of a source at a destination therefore never grows
       beyond one head's need, and a flow can keep no more packets
       outstanding than its share and that need allow. The admission unit
       itself, in a copy of ``tb_admit`` with acknowledgements 15 cycles
       after their heads and grants 12 cycles after their requests, sends
       3,000 such packets at 0.305 flit per cycle. To its own port (2 pages,
       acknowledgements after 11 cycles, grants after 10) it sends at 0.125.
       The review's model gives for one flow 0.72 to 0.74 with 2-flit frames
       at one hop and 0.36 to 0.38 at six hops in the 4x4 build, so the
       ``stream`` test (400 2-flit frames, 0.90) fails, and 0.08 to 0.19 for
       1-flit frames at one hop in the 8x8 build, where the share holds a
       single 1-flit packet. A lone 8x8 port sending the 1,200 1-flit frames
       of ``lone_source8`` from node 0 to uniform destinations runs at 0.33
       to 0.38 by the model (10 seeds), against 0.837 on the earlier rules.
       The 4x4 phases of ``lone_source_classes`` (1- and 2-flit frames to 60
       flows) hold at 0.998, because 6 packets per destination cover the
       round trip there.
     - critical
     - Adopted in the specification (Destination space). A source returns free
       lease only with a request, after an acknowledgement that carries
       wanted, and on a RECALL (H-2), so the pages that acknowledgements free
       while a request is outstanding stay with it. A request is made for a
       head that does not fit and also after a send that leaves less free
       space than the packet just sent, when nothing is asked. After its
       return it asks for
       ``min(72, POOL - lease, max(c - free, share + lease))``, so the holding
       of a stream doubles at each request (12, 24, 48 and 86 pages in the 4x4
       build, 2, 4, 8 and so on up to 130 in the 8x8 build). The review had
       proposed returns with a request, after a wanted acknowledgement and at
       the start of an idle period also while a request is outstanding. A copy
       of ``space_msg`` with that rule (the give-back after every
       acknowledgement removed, the idle return allowed while a request is
       outstanding, and the invariant "a waiting source holds no free lease"
       removed) found no deadlock and no short grant at the base, three-source
       and two-destination sizes (8,444,886 states for the last, in 834 s).
       With it the review's model gave 0.94 to 0.98 for one flow at one hop in
       both builds, 0.96 to 0.98 to the own port, 0.83 (node 0) and 0.885
       (node 27) for a lone 8x8 port over 15,000 1-flit frames to 60
       destinations and 0.38 to 0.43 for the 1,200-frame phase of
       ``lone_source8``, which the request after a send raised to 0.70 to 0.79
       from node 0. These figures are of the proposal, and the rates of the
       adopted rule are still to be measured.
     - top ``stream`` (4x4, seed 5) and top8 ``lone_source8`` (seed 311),
       both at 0.90 and not run, because the 4x4 bench does not build on
       this branch and the 8x8 bench is too large for the review. Admission
       test to add, ``one_flow_rate``: 3,000 1-flit packets to node 9,
       acknowledgements 15 cycles after their heads, grants 12 cycles after
       their requests, at least 0.97 flit per cycle, and ``own_port_rate``
       the same to node 5 with 11 and 10 cycles. Both fail on the present
       admission unit (0.305 and 0.125, seed 1). The model copy of the
       proposal must become a check of ``make model`` if it is adopted
   * - H-2
     - A port that visits a destination less often than once per idle
       period has its lease there returned between visits, so every packet
       above the standing share waits at admission for a request round trip
       with TREADY low. In the 4x4 build port 5 alone sends 49-flit class 1
       frames to uniform destinations among the 15 others. Each costs 13
       pages against a share of 12, a destination comes round every 735
       cycles on average, and the idle period is 128 cycles, so about 91% of
       the heads ask and wait. The review's model gives 0.76 to 0.78 flit per
       cycle (0.66 to 0.68 with the slower grant), 0.82 with 64-flit frames
       and 0.89 with 128-flit frames. In the 8x8 build every frame above 8
       flits costs more than the share of 2 pages and the period is 512
       cycles. Node 27 alone reaches 0.44 with 9-flit frames to 63
       destinations, 0.55 with 16-flit frames, 0.68 with 32-flit frames and
       0.60 with the lengths of ``throughput8`` (1 to 39 flits). The same
       wait falls on most packets at 8x8 saturation, where a source comes
       back to a destination every few thousand cycles, so ``throughput8``,
       already at 0.327 against 0.40, will fall further. Known limitations
       give the latency and the 8x8 saturation but not the rate of a lone
       port, which the statement of work sets at one flit per cycle.
     - major
     - Adopted in the specification (Destination space). There is no idle
       return, and a source keeps its lease until the destination needs it.
       While its chosen request does not fit, the grant unit sends a RECALL to
       every other source whose lease there is above 0, at most one per source
       for each chosen request and one message per cycle, and the source
       answers with a RETURN of ``min(lease, free)``. RECALL is message kind
       4, the kind field grows to 3 bits and the message to 26 bits, and a
       RECALL carries pages, class and wanted 0. Step 5 of the store argument
       and step 4 of the progress bound count the recalls, all sent within
       ``2 * NODES`` cycles of the choice, in place of ``2 * I``.
     - top-level tests to add. ``lone_source_long`` (4x4, seeds 1 and 2):
       port 5 alone, every sink ready, 600 49-flit class 1 frames to
       uniform destinations among the 15 others, then 300 64-flit frames,
       each phase after 320 idle cycles, at least 0.90 flit per cycle at the
       ingress from the first beat to the last. ``lone_source_medium8``
       (8x8, seed 312): node 27 alone, 1,000 9-flit and then 500 16-flit
       class 1 frames to uniform destinations, each phase after 1,100 idle
       cycles, at least 0.90. By the review's model both fail on the present
       rules. ``throughput8`` to be run again on the change
   * - H-3
     - In the 4x4 build source 2 holds a lease of 40 pages at port 9 and one
       packet of 52 pages (205 to 208 flits) there, so its free space is 0.
       A 288-flit head (72 pages) to port 9 is decided in the cycle in which
       the acknowledgement of the 52-page packet is applied. If both act on
       the state before that cycle, the decision returns ``min(40, 0) = 0``
       and asks for 72, while the acknowledgement finds no request
       outstanding and no wanted flag and gives nothing back. The source is
       left with ``used`` 0, a free lease of 40 and a head that needs 72, and
       the pool of port 9 has at most 34 free pages. Source 2 has no other
       packet at port 9, so no acknowledgement with wanted reaches it, and
       it makes no idle return while its request is outstanding. The head
       waits for ever, and because the chosen request holds the grant unit,
       so does every later request at port 9. With a wanted acknowledgement
       in the same cycle both sides return ``min(lease, free)`` of the same
       state instead, for example 10 pages each from a lease of 10, which
       leaves the 8-bit lease at 246. Simultaneous events allows both,
       because its row for an acknowledgement or grant meeting a head
       decision says only that the head is sent at once or waits. The
       admission unit holds the decision for a cycle in these cases (design
       description, Decision), so the RTL is as intended, but the reference
       model and any other implementation follow the specification.
     - major
     - Adopted in the specification. Destination space (rule 5 of the
       admission unit) and Simultaneous events say that a decision and an
       arriving ACK, GRANT or RECALL of the same destination in one cycle both
       act, the decision first and the message seeing its change. The
       Murphi model runs every event as its own step, so it covers both
       orders but not two events reading the same earlier state, and its
       earlier rule "acknowledgement beside an asking decision" went with the
       give-back it needed.
     - admission ``give_with_head`` (a wanted acknowledgement in the cycle of
       a head's decision: the head is sent and the return is 8 pages, not
       12), ``ack_meets_ask`` and ``grant_then_recall`` (a RECALL right after
       a grant, then a wanted acknowledgement while the head waits for a
       credit). The first and third fail on a broken copy whose return
       ignores the send of its cycle, and ``ack_meets_ask`` on one in which a
       request waits out an acknowledgement
   * - H-4
     - The class quotas of the grant unit are not defined for a class of
       weight 0. The rule takes the need of every chosen request from the
       quota of its class, and a class of weight 0 is chosen without a
       positive quota and never gains. With ``CLASS_WEIGHT`` 0x04040400 and
       ten 288-flit requests of class 0 alone at a destination, the class 0
       quota falls to -720 and keeps falling, so "a quota can fall to -71"
       is false and a field sized by it wraps. When class 0 is then given
       weight 4, its next request waits for 181 refills instead of
       ``ceil(72 / 4) = 18``. The reset value of the quotas is not given, and
       a class written to weight 0 with a positive quota is still one "with
       a pending request and a positive quota". The model of the grant
       testbench charges only choices of a class of nonzero weight, serves
       only such classes by quota and starts every quota at 0.
     - minor
     - Adopted in the specification. Destination space says that a choice of a
       class of weight 0 is not charged, that only classes of nonzero weight
       are served by quota, and that every quota is 0 after reset, so a quota
       never falls below -71.
     - ``space_quota`` (3 classes, weights 0 to 2 written at any time,
       needs 1 to 3) passes with the invariant "quota never below one less
       than the largest need" and an assertion that a request of a weighted
       class waits at most ``ceil(need / weight)`` refills.
       ``broken_weight_zero_charged`` charges choices of weight 0 classes and
       fails on the invariant. ``broken_weight_zero_refills`` does the same
       without the invariant and fails on the assertion (class 0 charged 3
       at weight 0, then given weight 1, waits 4 refills)
   * - H-5
     - In the 4x4 build ports 1 to 4 and 6 to 15 send 1-flit class 1 frames
       back to back to port 0. Each source can keep 6 packets in its share,
       84 in all against the 25 or so that keep sink 0 busy, so port 0
       delivers a packet and queues an acknowledgement in every cycle. Port
       5 then sends a 64-flit frame to port 0 (16 pages, need 4), which the
       pool of 74 free pages grants at once. Simultaneous events lets the
       egress send acknowledgements and grants in any order, so an egress
       that sends queued acknowledgements first holds the grant for as long
       as the stream lasts. Port 5 keeps TREADY low all that time and its
       frames to other ports wait. The progress bound covers this only
       through ``M``, which then has no bound. The queue size is not given
       either. Up to 128 acknowledgements can be queued at once (discard
       entry retires every packet of the ready queues in one cycle), and a
       grant can be queued for every source with a request pending, up to
       ``NODES``.
     - major
     - Adopted in the specification. Acknowledgements and space messages say
       that the egress sends from its acknowledgement queue and from its grant
       unit (GRANT and RECALL) through one message port, taking the two in
       round robin when both have a message, so neither waits more than one
       cycle for the other.
     - top-level test to add, ``grant_beside_acks`` (4x4, seeds 1 and 2):
       the traffic above for 20,000 cycles with every sink ready, port 5's
       frame handed to its driver at cycle 5,000. Its first beat must be
       taken at port 5 within 300 cycles and its last beat delivered within
       600 cycles, and every frame must be delivered once and in order
   * - H-6
     - In the 4x4 build with ``STALL_LIMIT`` 0 the sink of port 0 stops.
       Port 1 sends two 288-flit frames to port 0. The first needs 60 pages
       beyond its share and is granted, leaving 14 in the pool, and the
       second asks for 72 and is never granted. Port 2 has never sent to
       port 0 and sends one 60-flit frame to it (15 pages, need 3), then
       1-flit frames to port 3. Its request waits behind the chosen request
       of port 1 for ever, and so do its frames to port 3. Known limitations
       say that traffic from a port to a stopped port waits once the space of
       that port at the stopped port is used up, which does not cover port 2.
       Apart from this the limitation holds. Every packet taken by port 0
       owns its space, so no store waits, the mesh drains, and traffic
       between ports that send nothing to port 0 is not affected.
     - minor
     - Adopted in the specification. Known limitations say that a head from
       ``s`` to the stopped port that does not fit in the free space of ``s``
       there holds every later frame of ``s``, and with ``STALL_LIMIT`` 0
       waits for ever once the pool there is held by packets in the stopped
       store, even when ``s`` has never sent to that port. Every head above
       the standing share (48 flits in the 4x4 build, 8 in the 8x8 build) is
       then such a head.
     - top-level test to add, ``stopped_sink_pool`` (4x4, seed 1): the case
       above, and port 6 sends 1-flit frames to port 7 every 100 cycles.
       Until cycle 30,000 every frame from 6 to 7 must be delivered within
       ``3*H + 8 + 100`` cycles of being handed to its driver, and port 2
       must not take its first frame to port 3. ``STALL_LIMIT`` is then
       written to 4096, port 0 must enter discard within 4,200 cycles, and
       every frame from port 2 to port 3 must then be delivered once and in
       order
   * - H-7
     - Two sources wait for 72-page grants at one destination. In the 4x4
       build sources 1 and 2 send 288-flit heads to port 9 with nothing
       there. Each asks for ``min(72, 74, max(60, 12)) = 60``, source 1 is
       granted and the pool keeps 14, and the chosen request of source 2 does
       not fit. Port 9 sends source 1 a RECALL, which finds its 72 pages in
       use and returns nothing, and every acknowledgement of port 9 carries
       wanted. The next 288-flit head of source 1 finds free 0, and
       ``0 + 74 - 60 = 14`` is below 72, so neither that head nor the send
       before it asks. The acknowledgement of the first packet frees 72 pages
       and, being wanted, returns 60 of them, the head asks for 60 again, and
       source 2 is granted the 60 that came back. The two sources take turns
       with one such packet at port 9 at a time, as Known limitations say. In
       the 8x8 build the needs are 70 against 128 pages, with the same
       outcome. No deadlock or starvation arises, and ``lease`` stays within
       the pool, because the grant unit grants only from free pool pages.
     - holds
     - holds, by the argument of the case. The text is rewritten for the
       revised rules, under which an acknowledgement no longer gives lease
       back while a request is outstanding.
     - Murphi, to be carried into ``space_msg`` on the revised rules: two
       sources, a share of 2, a pool of 4 and costs up to 4, with the
       invariants "space conserved at every destination" and "no deadlock"
       and the liveness "every source drains to every destination whose sink
       runs". Model run ``space_rate.py hot --dest 0 --flits 288 --count 20``
       delivers the 300 packets of 15 sources at 0.878 flit per cycle
   * - H-8
     - An ACK and a GRANT of one destination reach one source in different
       cycles, because an egress sends one message per cycle, messages
       between two endpoints keep their order and the admission unit takes
       one message per cycle. In the 4x4 build source 2 holds a lease of 13
       at port 9 and a 100-flit packet there (25 pages, free 0) and decides a
       288-flit head. ``0 + 74 - 13 = 61`` is below 72, so the head waits
       without asking. The ACK of 25 pages (not wanted) leaves free 25, and
       the head, decided again, returns 13 and asks for
       ``min(72, 74, max(60, 12)) = 60``. The GRANT of 60 leaves free 72, and
       the head is sent at its next decision. A wanted ACK or a RECALL of port
       9 applied in the cycle after the GRANT meets that decision, which acts
       first by rule 5, so the return takes only what is free after the send.
       An ACK from port 9 and a GRANT from port 10 change different
       destinations.
     - holds
     - holds, by the argument of the case. The text is rewritten for the
       revised rules.
     - admission ``grant_then_recall`` (read in full), which gives a waiting
       100-flit head its GRANT and then a RECALL, and later a GRANT and then
       a wanted ACK while the head's VC has no credit, and checks that the
       head is sent within 6 cycles of its grant and that no return takes its
       pages (no return in the first part, a return of 2 and a lease of 17 in
       the second)
   * - H-9
     - The idle return is gone, so an idle period boundary no longer meets a
       decision. A RECALL or a wanted ACK of the destination of a decision in
       the same cycle takes its place. In the 4x4 build source 5 holds a lease
       of 13 at port 9 with nothing used (free 25) and decides a 100-flit head
       (25 pages) in the cycle in which a RECALL from port 9 is applied. The
       decision acts first. The head is sent, free falls to 0, and because
       ``0 + 74 - 13 = 61`` covers 25 the decision asks ahead, returning
       ``min(13, 0) = 0`` and asking for ``min(72, 61, max(25, 25)) = 25``.
       The RECALL then returns nothing. A RECALL applied one cycle earlier
       returns 13, and the head then waits and asks for
       ``max(25 - 12, 12) = 13``. Both keep ``used`` within ``held``. Both
       acting on the state before the cycle would send into 25 pages and
       return 13, leaving ``used`` 25 against 12 held, which rule 5 excludes.
     - holds
     - holds, by rule 5 of the admission unit. The text is rewritten for the
       revised rules.
     - admission ``give_with_head`` (read in full), which decides a 16-flit
       head that fits in the cycle of a wanted ACK of its destination and
       checks that the head is sent in that decision and the return leaves
       its pages (return of 8, lease 30). Admission test to add,
       ``recall_edge`` (seed 1): the case above with the RECALL applied one
       cycle before, in and one cycle after the decision. One cycle before, a
       RETURN of 13 and a REQUEST of 13 must be sent and the head must wait.
       In the same cycle and one cycle after, the head must be sent with a
       REQUEST of 25 and no RETURN. ``used`` must never exceed ``12 + lease``
   * - H-10
     - A flow reset while waiting packets of the flow are promoted. In the
       4x4 build flow 2 to 9 in class 1 has packets 10 to 14 waiting at port
       9 for packet 9, which is in the mesh. They hold at least 10 pages of
       source 2, so ``used`` of source 2 at port 9 is not 0 and bit 9 of
       ``DRAINED`` of node 2 reads 0 until all of them are delivered or
       retired. Step 4 of the procedure therefore never meets a waiting
       packet or a promotion of the flow, and with a single 9-bit ``used``
       per destination the bit covers the four classes. A reset made
       without the procedure is not specified, and its effect on other
       sources through the held pages is stated in Flow reset. The case uses
       no rule that the revision changed.
     - holds
     - holds, by the argument of the case, on the earlier and the revised
       rules.
     - top-level test to add, ``reset_at_drained`` (4x4, seeds 1 and 2):
       flow 2 to 9 in class 1 sends 30 frames of 1 to 8 flits while sink 9
       is ready one cycle in four, then the procedure of Flow reset is run
       with ``FLOW_RESET`` written in the cycle after ``DRAINED`` first reads
       1. No packet of the flow may be retired by the reset (no
       ``EGRESS_DROP``), the next frame of the flow must take number 0 and
       be delivered, and the other classes from 2 to 9 must lose nothing
   * - H-11
     - Number range and field widths on the revised rules. The doubling of a
       request is cut at ``POOL - lease``, and a GRANT that would take
       ``lease`` above the pool size is unexpected, so ``lease`` is at most
       the pool size and a source holds at most ``share + pool`` pages at a
       destination (86 in the 4x4 build, 130 in the 8x8 build, 76 and 130 at
       the own port), as before. A lease kept while idle is held longer but
       is no larger. Every packet costs at least 2, so at most 43 and 65
       packets of one flow are outstanding, and with 5 in the output stage
       and one at admission 49 and 71 are in the fabric, far inside the 2,048
       numbers that the egress lets wait. ``lease`` (8 bits) is at most 128,
       ``used`` (9 bits) at most 130, a RETURN carries at most 128 pages and
       any other message at most 72, and the egress holds at most 128
       packets.
     - holds
     - holds, by the argument of the case. The text is rewritten for the
       revised rules.
     - admission test to add, ``lease_ceiling`` (seed 1): 3,000 1-flit
       packets to node 9 with acknowledgements 60 cycles after their heads
       and grants 12 cycles after their requests. The needs must be 12, 24
       and 38 in that order, ``lease`` must reach 74 and never exceed it, no
       REQUEST may follow, and no more than 43 packets may be outstanding.
       Murphi, to be carried into ``space_msg``: the assertion "more packets
       outstanding in one flow than its space allows" at
       ``(share + pool) / 2`` and the invariant "store within capacity and
       descriptors", with the broken copies ``broken_send_short`` and
       ``broken_least_cost_one``
   * - H-12
     - A stopped sink with ``STALL_LIMIT`` 4096 and a full pool. In the 8x8
       build port 0 stops while its pool is leased out, part to sources whose
       packets wait in its ready queues and part to sources that hold free
       lease there and send nothing, and three sources have requests pending.
       While the chosen request does not fit, port 0 sends a RECALL to every
       lease holder, and those with free lease return it. At discard entry
       every packet of the ready queues is retired and acknowledged with
       wanted, so their sources return those pages, and the requests are
       granted in turn. A packet waiting for a predecessor at entry keeps its
       pages until the predecessor lands, which it does because the mesh
       never waits for a store, and is then retired. No store, VC or grant
       waits for the stopped sink beyond the stall limit, and only the
       sources that send to port 0 wait until then.
     - holds
     - holds, by the argument of the case. The text is rewritten for the
       revised rules, in which the RECALL takes the place of the idle return.
     - ``space_order`` (discard entry and exit at any time, with the
       invariants "ready queues empty in discard" and "no deadlock" and the
       liveness "every packet sent can be delivered or retired"), and its
       broken copies ``broken_discard_keeps_queue`` and
       ``broken_append_in_discard``. Grant bench ``recall_idle`` (read in
       full), in which a chosen request that does not fit draws one RECALL to
       each of two holders of free lease, both return, and no RECALL is sent
       while nothing is chosen
   * - H-13
     - RECALLs take the message port of a hot spot egress from its
       acknowledgements. In the 4x4 build ports 1 to 15 each send 2,000
       1-flit class 1 frames back to back to port 0, every sink ready. Each
       source runs short of its share of 12 pages and asks ahead, the pool is
       soon leased out, and most chosen requests do not fit, so each draws a
       RECALL to every other holder. A 1-flit packet needs one acknowledgement
       per cycle, and the egress sends one message per cycle in round robin
       with the GRANTs and RECALLs, so the sink can run no faster than the
       acknowledgements. The model gives port 0 0.775 flit per cycle (30,000
       acknowledgements, 1,521 GRANTs and 7,184 RECALLs in 38,721 cycles),
       port 5 as the hot spot 0.761, and port 27 of the 8x8 build with 63
       sources of 300 frames 0.675 (7,800 RECALLs). Without RECALLs, as under
       the earlier rules, the 4x4 figure is 0.974. 2-flit frames still reach
       1.000, because they need an acknowledgement only every other cycle.
     - major
     - An acknowledgement with the wanted flag returns free lease at its
       source as a RECALL does and follows every earlier GRANT on the same
       path, so it can stand for the RECALL. Grant unit rule 4 gains two
       sentences: the recall flag of a source is also set when an
       acknowledgement with the wanted flag is sent to it, and no RECALL is
       made for a source while an acknowledgement to it waits in the
       acknowledgement queue. Step 5 of the store argument holds as written.
       In step 4 of the progress bound the RECALLs of a choice are then sent
       within ``256 + 2 * NODES`` cycles, because the queue holds at most 128
       acknowledgements and sends at least one in two cycles. The model then
       gives 0.966 in the 4x4 build (790 GRANTs, 216 RECALLs) and 0.829 in
       the 8x8 build. The rest of the loss is GRANT traffic beside one
       acknowledgement per cycle, which one message port cannot carry. The
       designers must either let the egress send two messages per cycle, or
       give these figures for a hot spot of 1-flit packets in Known
       limitations and Performance.
     - top-level test to add, ``hot_spot_short`` (4x4, seeds 1 and 2): the
       traffic above, with port 0 delivering at least 0.95 flit per cycle
       from its first beat to its last and every frame delivered once and in
       order. Model run ``space_rate.py hot --dest 0 --flits 1 --count 2000
       --at-least 0.95`` fails on the revised rules (0.775) and passes with
       ``--variant ack_recalls`` (0.966). Top8 test to add,
       ``hot_spot_short8`` (seed 1): 63 ports, 300 frames each to port 27,
       rate checked against the figure the designers state
   * - H-14
     - The chosen source is sent wanted acknowledgements and returns lease
       that its own request does not need. In the 4x4 build sources 5 and 10
       each send 3,000 1-flit class 1 frames back to back to port 9. Both
       keep asking ahead, and the pool of 74 is soon leased out, so most
       chosen requests do not fit and every acknowledgement of port 9 carries
       wanted, those to the chosen source included. Say source 5 holds a
       lease of 36 with free 0, asks for ``min(72, 38, 48) = 38`` and is
       chosen. Each of its next 18 acknowledgements returns its 2 pages, so
       it sends nothing to port 9 until its lease is gone, and then its grant
       brings the same pages back. Step 5 already says that the chosen
       request needs no page of its own source's lease. The model gives port
       9 0.888 flit per cycle (6,000 acknowledgements, 387 GRANTs and 245
       RECALLs).
     - minor
     - Grant unit rule 3 sets the wanted flag only in acknowledgements to
       sources other than the chosen one. Step 5 holds as written. The model
       then gives 0.910, and 0.945 with the fix of row H-13 as well.
     - egress test to add, ``wanted_other`` (seed 1): sources 1 and 2 hold
       leases of 40 and 34 at the port, source 1 asks for 20 and is chosen
       with the pool at 0, and packets of both sources are delivered in turn.
       Every acknowledgement to source 1 must carry wanted 0 and every one to
       source 2 wanted 1 until the grant. Model run ``space_rate.py hot
       --dest 9 --sources 5,10 --flits 1 --count 3000`` with and without
       ``--variant spare_chosen``
   * - H-15
     - A lone 8x8 port starts slowly. The 8x8 share of 2 pages holds one
       1-flit packet, and a source builds its lease at each destination by
       its first few requests there. A port that starts with no lease, as
       after reset, waits at admission on many of its first visits to each
       of the 63 destinations. For the 1,200 1-flit frames to uniform
       destinations of the first phase of ``lone_source8`` (seed 311) the
       model gives 0.771 from node 0 and 0.830 from node 27, then 1.000 for
       the 2- and 4-flit phases after it, and 0.970 over 15,000 1-flit frames
       from node 0. With 9-flit frames (3 pages) every first visit waits for
       a request round trip, and 1,000 such frames from node 27 run at 0.880
       (65 waits), the 16-flit phase after them at 1.000. Both
       ``lone_source8`` and ``lone_source_medium8`` (row H-2) require 0.90 in
       every phase, so both fail their first phase. Known limitations give
       the wait of a single stream and of a packet above the share, but not
       the rate of a lone port that starts cold.
     - major
     - The designers must choose. If the rules stand, Known limitations give
       the rate of a cold start in the 8x8 build (about 0.77 with 1-flit
       frames and 0.88 with 9-flit frames over the first 1,200 and 9,000
       flits), and both tests send the frames of their first phase once
       unmeasured before the measured phases. A larger first request is not
       enough: with a least need of 8 pages the model gives 0.890 for the
       1-flit phase from node 0.
     - top8 ``lone_source8`` (seed 311) and ``lone_source_medium8`` (seed
       312), not run. Model runs ``space_rate.py phases --side 8 --src 0
       --flits 1,2,4 --count 1200 --seed 311`` and ``space_rate.py phases
       --side 8 --src 27 --flits 9,16 --count 9000 --seed 312``
   * - H-16
     - A flow of 1-flit frames from port 0 to port 63 of the 8x8 build (14
       hops) needs about ``4H + 11 = 67`` packets outstanding to run at one
       flit per cycle, but its source can hold at most 130 pages there, 65
       packets of 2 pages. The held space alone caps the flow near 0.97, and
       the model gives 0.898 over 3,000 frames and 0.938 over 10,000, against
       0.973 with 2-flit frames. Sequence number range gives the 65 packets
       but not the rate.
     - minor
     - Known limitations state that a flow of 1-flit packets runs at most 65
       packets per acknowledgement round trip, which is below one flit per
       cycle over about 13 hops or more in the 8x8 build.
     - top8 test to add, ``diagonal_flow`` (seed 1): 10,000 1-flit class 1
       frames from port 0 to port 63, then 3,000 2-flit frames, every sink
       ready. ``used`` of node 0 at node 63 (state probe) must never exceed
       130, every frame must be delivered once and in order, and the 2-flit
       phase must reach 0.95 flit per cycle
   * - H-17
     - A head that the holding of its source covers asks anyway and gives
       back the pages it is waiting for. In the 4x4 build a stream of 1-flit
       packets from source 5 to port 9 has reached a lease of 74 and stops
       with 41 packets outstanding (free 4), and a RECALL then returns those
       4 pages, leaving a lease of 70 and free 0 against 82 held. Its next
       head has 288 flits. No grant could cover the head while free is below
       ``72 - (74 - 70) = 68``, so it waits. Once 34 packets are
       acknowledged, free is 68 and the head asks. It returns 68 pages and
       asks for ``min(72, 72, max(72, 14)) = 72``, although two more
       acknowledgements would have sent it from its own holding of 82. The
       head then waits for a grant, behind any other chosen request at port
       9, which can take the 68 pages first. This is safe, only slower.
     - minor
     - Rule 2 makes a request for a head that does not fit only when
       ``share + lease`` is also below ``c``, so a head that its source's
       holding covers waits for the acknowledgements of the earlier packets.
       If its lease is recalled or returned on a wanted acknowledgement
       meanwhile, the holding falls below ``c`` and the head asks then. Step
       7 holds, because those packets drain by steps 2 to 4.
     - admission test to add, ``own_cover`` (seed 1): the case above, with
       acknowledgements held until the 41 packets are out and the lease is
       74, then the RECALL, the 288-flit head and the acknowledgements one per
       cycle. After the RETURN of 4 no RETURN and no REQUEST may be sent, and
       the head must be sent within 6 cycles of the 36th acknowledgement. The
       present rule sends a RETURN of 68 and a REQUEST of 72 after the 34th
   * - H-18
     - Two sources each hold lease that the chosen request of the other
       needs. In the 4x4 build source 1 waits with a 288-flit head at port 9,
       its request chosen there, and holds a free lease of 30 at port 10.
       Source 2 waits with a 288-flit head at port 10, its request chosen
       there, and holds a free lease of 30 at port 9. Port 9 sends a RECALL
       to source 2 and port 10 one to source 1. Each admission unit applies
       its RECALL whatever its waiting head, because a return depends only on
       the state at the destination of the message, so both return 30 pages,
       both requests are granted and both heads are sent. Pages in use at the
       other port come back by wanted acknowledgements. The same holds for any
       cycle of sources and destinations, because no return waits for a head.
     - holds
     - holds, by the argument of the case.
     - Murphi, to be carried into ``space_msg`` at two destinations (size
       ``two``) on the revised rules, with the invariant "no deadlock".
       Top-level test to add, ``crossed_leases`` (4x4, seed 1): port 1 sends
       200 1-flit frames to port 10 and port 2 200 to port 9, with acks
       delayed by holding sinks 9 and 10 ready one cycle in two, so that
       both hold leases (state probe). After both have drained, port 1 sends
       a 288-flit frame to port 9 and port 2 one to port 10 in the same
       cycle. Both must be delivered within 2,000 cycles, and each port must
       have sent a RECALL
   * - H-19
     - A RECALL that reaches a source after its lease was returned, for
       example on a wanted acknowledgement sent just before it, returns
       ``min(0, free) = 0`` and sends nothing. A RECALL never reaches a lease
       granted after it, because a GRANT to that source is made only after
       the chosen request is granted and the next one chosen, and it follows
       the RECALL on the same path. A RECALL can reach a source whose own
       request has been chosen since. It then returns free lease that the
       request does not need, and the grant still covers the head, because
       the head asked with ``lease`` or ``free`` at 0 and ``free`` never
       falls below its value at the request. An admission unit never finds a
       RECALL unexpected, and its RETURN is at most its ``lease``, which is
       at most the lease the egress holds for it, so no RETURN is unexpected.
     - holds
     - holds, by the argument of the case.
     - grant bench ``recall_chosen`` and ``recall_once`` (read in full),
       which check that the chosen source is never recalled and that each
       holder is recalled once for each chosen request. Admission test to
       add, ``late_recall`` (seed 1): a RECALL from node 9 with lease 0 and
       nothing used must send nothing and report nothing. Then a 100-flit
       head to node 9 with a 60-flit packet outstanding there asks (free 0),
       a RECALL arrives, then its GRANT. The head must be sent within 6
       cycles of the grant, and ``used`` must never exceed ``12 + lease``
   * - H-20
     - Request, grant, recall and return cycling. In the 4x4 build source 5
       waits with a 100-flit head at port 9, holding only its share, and is
       granted 13. Port 9 chooses the request of source 6 next, which does
       not fit, and sends source 5 a RECALL at once, while the head has no
       credit on its VC. Were the RECALL to take ``min(lease, free)``, the 13
       granted pages would go back, the head would ask again, and with the
       credit late each time it could be granted and recalled for ever. Rule
       4 keeps the 25 pages of a head that fits and waits only for a credit,
       so it is sent when the credit comes. Rule 5 sends a head that a GRANT
       covers before a later message of its destination acts, and a head
       that does not fit keeps the free pages it had at its request, so every
       grant covers the head it was asked for and no cycle arises.
     - holds
     - holds, by rules 4 and 5 of the admission unit.
     - admission ``grant_then_recall`` (read in full, see row H-8). Murphi
       rule to add to ``space_msg``: "head covered by a grant waits for a
       credit", with the liveness "every source drains" and a broken copy in
       which a RECALL takes ``min(lease, free)`` from such a head, which must
       fail on the liveness
   * - H-21
     - A need cut by ``POOL - lease``. In the 4x4 build a stream from
       source 5 to port 9 with a lease of 36 sends a 1-flit packet that
       leaves free 0 and asks ahead for ``min(72, 38, max(2, 48)) = 38``, so
       it holds the whole pool and asks no more there, because
       ``free + 74 - 74`` covers no cost that free does not. The cut never
       goes below ``c - free``, because a request is made only when
       ``free + POOL - lease >= c``, and never to 0, because ``c`` is above
       ``free`` in both cases of rule 2. When another source needs the pool,
       the RECALL and the wanted acknowledgements bring it back (row H-14
       gives the cost), and a chosen request with a cut need needs no page of
       its own source's lease.
     - holds
     - holds, by the argument of the case.
     - admission ``lease_ceiling`` (row H-11), whose needs 12, 24 and 38
       show the doubling and the cut. Admission ``cover_check`` (read in
       full) checks that no request is made while no grant could cover the
       head, and that the head is sent within 6 cycles of the acknowledgement
       that covers it
   * - H-22
     - Messages in flight at reset and at a flow reset. ``rst_n`` empties the
       acknowledgement mesh and the message queues of both ends, returns
       every lease to its pool and clears the requests and the recall flags,
       at the same edges at every tile, so a GRANT, RETURN or RECALL on its
       way is lost together with the state it would change, and no page is
       lost or counted twice. A ``FLOW_RESET`` or ``FLOW_FENCE`` changes no
       space state, and a message in flight is applied as usual. A waiting
       head dropped by a fence leaves its request outstanding, and its grant
       only raises the lease, which a later RECALL or wanted acknowledgement
       can take back.
     - holds
     - holds, by the argument of the case.
     - top-level test to add, ``reset_in_recall`` (4x4, seed 1): ports 1 and
       2 send 288-flit frames to port 9, and ``rst_n`` is low for one edge in
       the cycle in which port 9 sends its first RECALL (probe). After reset
       every port sends 50 frames of 1 to 288 flits to uniform destinations.
       Every frame must be delivered once and in order, no ``PROTOCOL`` may
       be reported, and at the end the pool of every port and the leases
       held there must add up to 74 (state probe)
   * - H-23
     - The rate of one flow. In the 4x4 build a flow of 3,000 1-flit frames
       from port 5 to port 9 (one hop) grows its holding from 12 to 24 and
       48 pages by two requests ahead, and the model gives 0.995 flit per
       cycle. From port 0 to port 15 (six hops) it reaches 86 pages by three
       requests and gives 0.984 (0.889 over 400 frames, 0.959 with 400 2-flit
       frames), to the own port 0.990, and 400 2-flit frames at one hop, as
       in the ``stream`` test, give 0.994. In the 8x8 build one hop gives
       0.987. The fault of row H-1 is mended, apart from row H-16.
     - holds
     - holds, by the argument of the case.
     - admission ``one_flow_rate`` and ``own_port_rate`` (read in full),
       which send 3,000 1-flit packets to node 9 and to the own node with
       acknowledgements after 15 and 11 cycles and grants after 12 and 10,
       and require at least 0.97. Admission test to add,
       ``far_flow_rate`` (seed 1): the same from node 0 to node 15 with
       acknowledgements after 35 cycles and grants after 22, at least 0.97.
       Model runs ``space_rate.py flow --dest 9 --at-least 0.97`` and
       ``--dest 5``, which pass, and fail with ``--variant earlier`` (0.412
       and 0.154)
   * - H-24
     - A lone 4x4 port. Port 5 alone sends 3,000 1- and 2-flit frames to the
       15 other ports (the 60 flows of ``lone_source_classes`` in space
       terms, because space is kept per destination), and the model gives
       1.000, with 1-flit frames only 0.996. Every destination is visited
       about once in 15 packets, so the share of 12 covers most of the round
       trip and the leases kept between visits cover the rest. With 49-flit
       frames (13 pages), as in ``lone_source_long``, each destination waits
       once, at its first visit, and the model gives 0.992, and 0.988 with
       64-flit frames. The fault of row H-2 is mended in the 4x4 build.
     - holds
     - holds, by the argument of the case.
     - top ``lone_source_classes`` (seeds 335 and 334, read in full), whose
       phases start after 320 idle cycles and require 0.90, not run. Top
       ``lone_source_long`` of row H-2, to add. Model runs ``space_rate.py
       lone --flits 1,2 --count 3000`` and ``--flits 49 --count 600``
   * - H-25
     - A hot spot of 288-flit frames. Ports 1 to 15 of the 4x4 build each
       send 20 such frames to port 0. The pool holds one lease of 60 at a
       time, so the port carries one packet at a time with an
       acknowledgement, a return and a grant between them, as Known
       limitations say, and the model gives 0.878 flit per cycle (0.864 for
       63 sources at port 27 of the 8x8 build). Each grant is followed by a
       RECALL to the source just granted, whose pages are all in use and
       which returns nothing (299 RECALLs for 300 grants). That costs one
       message per 288-flit packet. Requests are served in turn, so no
       source starves.
     - holds
     - holds, as Known limitations state.
     - model run ``space_rate.py hot --dest 0 --flits 288 --count 20``.
       Top-level test to add, ``hot_spot_long`` (4x4, seed 1): the traffic
       above, every frame delivered once and in order, port 0 at least 0.85
       flit per cycle, and no source's frame delivered twice between two
       frames of another source that were waiting at admission
   * - H-26
     - A stopped sink with ``STALL_LIMIT`` 0 and requests made ahead. In the
       4x4 build port 0 stops while ports 1 and 2 stream 1-flit frames to it.
       Both ask ahead, and once the store of port 0 holds their holdings the
       chosen request, made ahead with no head waiting for it, never fits. It
       holds the grant unit of port 0 for ever, so any port whose head to
       port 0 does not fit waits for ever with TREADY low, as Known
       limitations say. The request made ahead does not stop its own port,
       but the next head of that port to port 0 does not fit and waits.
       RECALLs of port 0 go only to sources that hold lease there and change
       only their state at port 0, so traffic between ports that send
       nothing to port 0 is not affected. With ``STALL_LIMIT`` 4096 port 0
       enters discard and every request is granted (row H-12).
     - holds
     - holds, as Known limitations state.
     - ``stopped_sink_pool`` of row H-6, to add, with ports 1 and 2
       streaming 1-flit frames to port 0 from cycle 0

The tests that rows H-1 to H-26 name as to add were written afterwards. The
table gives their results on the RTL with the flow epoch and the reset guard
(4x4 top-level tests on the RTL just before those two changes, which do not
touch space), run one by one from the benches of ``make test``. The 8x8 tests
are run only by ``make test8``.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Row
     - Test
     - Result
   * - H-1
     - admission ``one_flow_rate``, ``own_port_rate``, top ``stream``
     - pass
   * - H-2
     - top ``lone_source_long_seed1`` and ``_seed2``
     - pass
   * - H-6, H-26
     - top ``stopped_sink_pool``, ``stopped_sink_stream``
     - pass
   * - H-7, H-8
     - top ``grant_beside_acks_seed1`` and ``_seed2``
     - pass
   * - H-9
     - admission ``recall_edge``
     - pass
   * - H-10
     - top ``reset_at_drained_seed1`` and ``_seed2``
     - pass
   * - H-11
     - admission ``lease_ceiling``
     - pass, needs 12, 24 and 38, lease at most 74, at most 43 packets
       outstanding
   * - H-13
     - top ``hot_spot_short_seed1`` and ``_seed2``, top8 ``hot_spot_short8``
     - fail at 0.906 flit per cycle against 0.95 (known failures), the 8x8
       test not run
   * - H-14
     - egress ``wanted_other`` and ``wanted_other_mesh8``
     - pass
   * - H-15
     - top8 ``lone_source8`` and ``lone_source_medium8``
     - not run
   * - H-16
     - top8 ``diagonal_flow``
     - not run in the 8x8 build
   * - H-17
     - admission ``own_cover``
     - fails, a RETURN of 68 and a REQUEST of 72 after the 34th
       acknowledgement (known failure)
   * - H-18
     - top ``crossed_leases``
     - pass, both 288-flit frames delivered 642 cycles after they were
       presented, one RECALL from each port
   * - H-19
     - admission ``late_recall``
     - pass
   * - H-20
     - Murphi rule "head covered by a grant waits for a credit"
     - not written
   * - H-22
     - top ``reset_in_recall``
     - passes, but ``rst_n`` reaches the units after the first RECALL has
       left its tile, so the test does not lose a RECALL in flight
   * - H-23
     - admission ``far_flow_rate``
     - pass at 0.979 flit per cycle
   * - H-24
     - top ``lone_source_classes_seed1`` and ``_seed2``
     - pass
   * - H-25
     - top ``hot_spot_long``
     - fails at 0.843 flit per cycle against 0.85 (known failure)

Rows W-1 to W-7 come from a review of a proposed wait limit for the packets
that a ``FLOW_RESET`` without the fence can leave waiting at the destination.
The proposal retired every packet that was still waiting at the second of two
marks 1,048,576 cycles apart, with the expected number of its flow unchanged.
The review worked from the interface specification and the proposal, ran an
event model of one flow under the limit, and ran a case of its own in copies of
the egress unit bench (4x4 and 8x8 builds) on the RTL of that time. The model
and the copied bench were not kept, because the proposal was withdrawn. Rows
W-1 to W-3 are faults, and the change of rows E-1 to E-10 replaced the
proposal.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - W-1
     - A retirement by time leaves a gap in a live flow. Packet ``e`` is held
       in the mesh past two marks while ``e + 1`` waits. ``e + 1`` is retired,
       ``e`` then arrives and is appended, and the expected number stops at
       the retired number, so every later packet of the flow waits and is
       retired in turn until the numbers wrap. The event model lost 4,096
       good packets, and the source waited at admission 94 times for 524,288
       cycles or more.
     - major
     - Withdrawn. No packet of a live numbering is retired by time.
     - none needed, because nothing is retired by time
   * - W-2
     - The time from a send to the egress decision has no bound below the
       limit. With ``CLASS_WEIGHT`` 0x04040004 a class 1 head behind class 2
       and 3 streams at one router is never served while they run, and with
       weights 255, 1, 255, 255 ten 288-flit class 1 frames ahead of it at
       one port hold it past 2,097,152 cycles. A waiting follower of such a
       head would be retired in normal operation.
     - major
     - Withdrawn, as row W-1.
     - none needed, as row W-1
   * - W-3
     - Two waiting packets with one number. After a reset without the fence
       an old packet numbered 1 waits beside the new packet numbered 1. When
       the new packet 0 is decided both are marked due and promoted, and the
       promotions write the expected number 2, 3 and then 2 again, so the new
       packet 3 and every later one wait for ever. Shown on the RTL of that
       time in a copy of the egress bench.
     - major
     - Fixed with rule 4 of the flow epoch change (row E-1): a promotion
       appends one packet per number and retires every other waiting packet
       of that number as behind.
     - egress ``duplicate_number`` and ``duplicate_number_mesh8``
   * - W-4
     - Retired packets free their pages through the reader. A packet retired
       at a stopped sink with ``STALL_LIMIT`` 0 is queued as a drop entry
       behind packets that are never read, so its pages stay held.
     - minor
     - Carried into row E-5.
     - as row E-5
   * - W-5
     - Events in one cycle with a retirement by the limit (a promotion of the
       same packet, a flow reset, a fence, a lost descriptor word, the reuse
       of a descriptor) had no rule.
     - minor
     - Withdrawn with the proposal.
     - none needed
   * - W-6
     - Retirements after promotions have no bounded window while a promotion
       is due in every cycle.
     - minor
     - Withdrawn with the proposal.
     - none needed
   * - W-7
     - The root cause is that a packet sent before a reset cannot be told
       from one sent after it. One header bit (the unused bit 1 of the mode
       field) can carry a flow epoch that every reset toggles at both ends.
     - minor
     - Adopted as the flow epoch (rows E-1 to E-10).
     - as rows E-1 to E-10

Rows E-1 to E-10 come from a review of the flow epoch, which replaced the
wait limit. Every flow has a 1-bit epoch at both ends, toggled by each
``FLOW_RESET`` at both tiles in one cycle and carried in the header bit that
the mode field no longer uses, and the egress retires a head of another epoch
at its decision. The review worked from the interface specification and the
proposal, read the admission and egress decide RTL for the reset cycle, ran an
exhaustive state model of one flow (any delivery order, waiting and due
packets, promotions after any delay, resets and both fences, space counted in
packets) in eleven configurations, and ran three cases of its own in copies
of the egress unit bench at both builds. The model and the copies were not
kept in the tree. Rows E-1 to E-6 are faults, and rows E-7 to E-10 are minor
points and a holding case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - E-1
     - A head in sequence beside a due packet of the same number. After two
       resets or a fault an old packet numbered 1 waits at expected number
       0. The new packet 0 is appended and the old packet becomes due, and
       the new packet 1 is decided before the promotion turn comes, so it is
       appended too. The promotion then writes the expected number 2 after
       the decisions had moved it to 4, and every later packet waits. Shown
       on the RTL of that time.
     - major
     - Fixed. A head whose number is held by a packet of its flow that
       waits, is due or is being promoted is retired as behind at its
       decision, so one packet per number is appended and a promotion moves
       the expected number on by exactly one.
     - egress ``duplicate_number``, ``duplicate_number_mesh8`` and
       ``stale_beside_promotion`` (both builds), checker properties
       ``number_taken_once`` and ``promote_moves_forward``
   * - E-2
     - Two resets of one flow while a packet sent before both is still in
       the mesh return the epoch to that packet's value. In the 4x4 build a
       288-flit packet of flow 0 to 15 numbered 9 lands after two resets 200
       cycles apart and waits with 72 pages, 60 of them leased. The next
       288-flit head of port 0 cannot be covered by any grant, so it waits
       for good with TREADY low, and a request of another source at port 15
       for more than 14 pages holds the grant unit for good.
     - major
     - Fixed by the reset guard. A ``FLOW_RESET`` naming source ``s`` and
       destination ``d`` is refused with ``PSLVERR`` while an earlier reset
       from ``s`` to ``d`` has not drained, so no packet survives two resets
       in the mesh.
     - csr ``guard``, ``guard_random_seed1`` and ``guard_random_seed2``, top
       ``flow_reset_guard_seed1`` to ``_seed3``
   * - E-3
     - A head decided at the source in the cycle of the reset keeps the old
       number. If it carried the toggled epoch, one reset would bring the
       bug back.
     - minor
     - Fixed. Such a head carries the epoch of the numbering its number came
       from, and the destination retires it as stale.
     - admission ``epoch`` and ``epoch_seed2``
   * - E-4
     - The expected number is read one cycle before the decision and a reset
       in between is forwarded. An epoch read at the same stage would meet a
       head selected in the reset cycle with the old epoch and the new
       expected number.
     - minor
     - Fixed. A registered compare covers a reset in the cycle before the
       decision, and a head decided in the reset cycle is judged by the epoch
       and number from before the reset.
     - egress ``reset_at_decision`` and ``reset_before_decision`` (both
       builds)
   * - E-5
     - Packets retired by a reset or a fence leave through the ready queue of
       their class, behind packets that a stopped sink never takes, so with
       ``STALL_LIMIT`` 0 their pages and acknowledgements wait. The
       specification said that no such packet keeps its pages.
     - minor
     - The specification now says that they leave when the reader reaches
       them. Only sources that send to the stopped port wait, as Known
       limitations already say of a stopped sink.
     - the review's probe, not kept in the tree
   * - E-6
     - The 2-bit mode field is compared with ``MODE_ORDERED`` in the router,
       the admission checker, the formal arrival rule and the router bench,
       so an ordered head with epoch 1 would be routed as open.
     - major
     - Fixed. ``epoch`` and ``mode`` are separate 1-bit fields of the
       header, and every user reads ``mode`` alone.
     - router bench (heads drawn with both epochs), formal arrival rule
   * - E-7
     - The epoch flops carry no code. An upset makes every later packet of
       its flow stale until ``rst_n``.
     - minor
     - Listed in Known limitations.
     - none
   * - E-8
     - The order of a lost expected-number word and a stale head at one
       decision was not stated.
     - minor
     - Fixed. A fenced flow is checked first.
     - none yet; no bench case meets a lost expected-number word at a
       stale head
   * - E-9
     - Acknowledgements of old packets. They never write the sequence word,
       the outstanding count of a flow returns to 0 once traffic drains, and
       the space part is exact.
     - holds
     - holds, by the argument of the case.
     - top ``unfenced_load_seed1`` to ``_seed6``
   * - E-10
     - A header lost in both copies is used unrepaired at landing, so a wrong
       epoch retires the packet as stale and leaves a gap in its flow, as a
       wrong number already did.
     - minor
     - Listed in Known limitations.
     - none
