Pherkad-NoC design
==================

The fabric is a mesh of identical tiles (``phk_node``), each joining one
line-card port to the mesh, with one register block (``phk_csr``) beside it.
``phk_fabric`` instantiates the tiles and the register block, connects
neighbouring tiles by their data links and acknowledgement links, and exposes
the flat ports. One clock and one synchronous reset drive everything. The 8x8
build is placed and routed one tile at a time from one configuration, and the
tile is the unit of that flow.

Units
-----

======================  ===============================================================
Module                  Function
======================  ===============================================================
``phk_fabric``          flat ports, tile array, register block
``phk_node``            one tile, its units and its counters
``phk_ingress``         AXI4-Stream slave, frame checks, flit building, error tails
``phk_admit``           sequence numbers, admission modes, reservations, injection
``phk_router``          five-port VC router
``phk_egress``          landing buffers, reorder store, AXI4-Stream master, discard
``phk_ack_router``      one node of the acknowledgement mesh
``phk_csr``             APB registers, configuration fan-out, counters, error log
primitives              SECDED, dual-copy select, arbiters, FIFO, skid, RAM wrappers
======================  ===============================================================

Each unit has its own directory under ``rtl`` with a file list, and
``rtl/phk.f`` lists the whole design.

Units meet through SystemVerilog interfaces with modports: ``phk_link_if``
for flits and credits, ``phk_inject_if`` from ingress to admission,
``phk_ack_if`` for acknowledgements, ``phk_axis_if`` for the streams,
``phk_stat_if`` for counter increments and error events, ``phk_csr_if`` from
the register block to each tile and ``phk_apb_if`` for the bus. The units
inside the router meet through the router interfaces listed under Router,
Unit wiring. Types, widths and register constants are in the package
``phk_pkg``. Every unit has a checker module bound to it that holds its
assertions.

Tile
----

Inside a tile the data path runs ingress, admission, router local input, the
mesh, router local output, egress. The router's four other ports connect to
the neighbouring tiles, with index ``port - 1`` on the tile boundary (east,
west, north, south). Every signal that leaves a tile comes from a register.

The tile has flat ports, because it is the place-and-route unit of the 8x8
build, and its node number is an input strapped by ``phk_fabric``, so every
tile is the same module. The interfaces start inside the tile.

The tile also holds the free-running 16-bit cycle counter ``now``, its sixteen
32-bit counters, which add the registered increments reported by its units,
and the merge of its units' error events into one report per cycle (lowest
kind first) for the register block.

The zero-load latency through a tile chain is built up as follows.

===========================================  ======
Step                                         Cycles
===========================================  ======
ingress, first beat to flit                  1
admission stage and table read               1
admission decision and link register         1
each router on the path, link included       3
egress bypass to the output register         1
===========================================  ======

A packet crossing ``H`` links passes ``H + 1`` routers, which gives
``3*H + 7``.

Reset distribution
------------------

``rst_n`` is registered once in ``phk_fabric`` (``reset_q``). That register
drives the ``rst_n`` port of every tile and, through a second register
(``csr_reset_q``), the register block, which therefore leaves reset with the
tiles and never takes an error report or a read answer from a tile still in
reset. Each tile registers its ``rst_n`` again, once for each of its six units
and once for its own entry register and ``now``, and each of these registers is
the reset of what it drives. A reset net thus runs either across the fabric
from ``reset_q`` to the tiles, which the fabric run times, or from a tile's
register into one unit, which the layout of that unit times from its ``rst_n``
port. The seven registers of a tile carry the ``keep`` attribute, because
synthesis would otherwise merge them into one register driving every unit.

The ports are gated in ``phk_fabric`` by ``rst_n`` and by ``ports_reset_q``,
which is high when ``rst_n`` was sampled high at both of the last two edges.
They are therefore idle from the first edge at which ``rst_n`` is sampled low
until the units have left reset, which is two edges after ``rst_n`` rises.
Inside a tile the units run on for two cycles after ``rst_n`` falls, and what
they do then is cleared when their reset arrives.

Ingress
-------

The ingress samples TUSER on the first beat, runs the head checks at once and
builds flits in a small FIFO in front of the admission unit, so TREADY is
registered and never depends on the mesh. The payload check bits are generated
here, and the birth time is the value of ``now`` when the first beat was
presented. The body checks (short, long, TKEEP hole, idle gap) run on every
beat. On a body error the frame is dropped if its head is still in the FIFO,
otherwise the current or next flit becomes an error tail and the rest of the
frame is consumed without being forwarded. The declared length in flits is
carried in the header and the byte count of each beat in the payload word.

Admission
---------

The admission unit keeps, per destination and class, the next 12-bit sequence
number and the counts of packets sent and acknowledged in each mode, and per
destination the state of this source's reservation in flops. A flow's
outstanding packets in a mode are its sent count less its acknowledged count,
modulo the width of the field (2 bits for open and reserved, 8 for ordered).
The mode rules are applied in order (open, ordered, reserved, wait). A waiting
packet holds the ingress until an acknowledgement makes it eligible, and it is
then sent ordered or reserved. The unit encodes both control and header
copies, sets the first route from its own position and drives the router's
local input through a link register with credits, on VC ``2c`` for open and
reserved packets and ``2c+1`` for ordered ones. Acknowledgements arrive from
the acknowledgement mesh and are always accepted. An acknowledgement that
finds nothing outstanding, or a release of a reservation that is not held,
changes no table and is reported as ``PROTOCOL``.

The idle condition of the open rule is kept in two flop vectors of one bit
per flow. One marks the flows that sent a head in the current period of
``2**idle_period_w(NODES)`` cycles (8 per node, so 128 in the 4x4 build and
512 in the 8x8 build) and the other those that sent one in the current or the
previous period. At the end of a period the first vector
becomes the second and is cleared. The bits are set from the sent table
write a cycle after the decision, which keeps the decision's late signals out
of their inputs, so a send from the last cycle of a period is added to the
second vector alone in the first cycle of the next. The decision reads the
second vector at the staged flow, together with the pending table write of the
previous cycle. The vectors cost 128 flops in the 4x4 build and 512 in the
8x8 build. A flow reset leaves them as they are.

At zero load a sequenced acknowledgement reaches the admission unit
``6 + 5*H`` cycles after its head is on the local link (3 cycles for each data
router and 2 for each acknowledgement router, measured at every distance of
the 4x4 build by ``top/latency_ordered``). That is 76 cycles, or 79 from
decision to decision, over the 14 hops of the 8x8 build, so both periods are
longer than every zero-load round trip and a flow that sends once per period
or more often stays ordered. The period grows with the node count because a
lone source spreads its packets over every other node. At line rate each flow
then sends about once in ``NODES - 1`` cycles with geometric gaps, and with a
period of 128 cycles in the 8x8 build many of its heads would find their flow
idle, each of them starting again with an open packet and a wait. A flow whose
packets are more than two periods apart sends each one open on the adaptive
VCs, which keeps adaptive routing for the sparse flows of a loaded mesh. With
every source saturated at 8x8 with uniform destinations, a flow carries about
one packet in 3,900 cycles, so about 18% of the packets that find nothing
outstanding follow another of their flow within the idle window (1.5 periods
on average) and are sent ordered.

Each class has a counter of 7 bits (28 flops in all) for the escape VC of the
local link. It counts the cycles in which the credit count of that VC is below
16 and no credit of the VC arrives, is cleared by a credit of the VC or when
all 16 credits are back, and stops at 64. At 64 the class is stalled and the
decision treats every flow of the class as idle, so a flow with nothing
outstanding goes open on the adaptive VC instead of queueing behind a stopped
sink's packets in the local escape VC. The counters read only the credit
counts and the credit input, so they add one OR term per class to the idle
input of the decision.

The flow tables are in RAM behind the protected wrapper ``phk_ram_ecc``, which
encodes every word with SECDED and keeps two copies written together (see the
interface specification, State tables). Sends write the sent table and
acknowledgements the acknowledged table, so a send and an acknowledgement of
different flows are written in the same cycle. Each table has one pair of
copies read for the head and one read for the acknowledgement, four pairs in
all, and a flag per flow in flops, cleared at reset, says whether the table has
an entry for the flow yet (a flow without one reads as zero). The reservation
flags stay in flops, because a RAM of one bit per destination would need a
valid flag per destination in flops as well.

The wrapper also writes damaged words back. In the cycle a read returns, the
unit marks it as used (``rd_check``) with the same condition that qualifies
its error counts. A used read that finds an error in one or both copies, and
is not lost in both, loads a write-back register with the address, the
damaged copies and the decoded word. The register writes those copies in the
first cycle without a functional write, which always takes the port. It is
not loaded when the word was written in the read cycle or is written in the
return cycle, and a functional write of its word while it waits clears it, so
a stale value is never written. A read of the word while the write-back waits,
or in the cycle it is done, returns the value held for the write-back, and the
wrapper masks the error flags of the copies being written back so that the
fault is counted once. A read registers that value with its address, because a
write-back done in the read cycle can be followed at once by another. A copy
found damaged while its word waits is added to the waiting write-back, and the
word is reported lost only when no write-back of it is pending. The bound
checker compares every write-back with the last functional write of its word.

A flit from the ingress first enters a stage register, and a head's table
words are read as it enters. The head is decided from the stage in the next
cycle, so admission takes two cycles and still sends one flit every cycle.

=====================  ==================================================================
Step                   Timing
=====================  ==================================================================
head enters the stage  both tables read at its flow
head decided           RAM words, with the writes of the entry cycle and of this cycle
                       forwarded when they name the same flow; a waiting head keeps its
                       words in registers that follow every write and reset of its flow
head sent              sent table written one cycle later with the new sequence number
                       and count
acknowledgement        both tables read at its flow as it arrives, checked and counted
                       a cycle later with the two writes before forwarded, and the
                       acknowledged table written in the cycle after that
=====================  ==================================================================

A head of the same flow can therefore follow the previous head in the next
cycle, and an acknowledgement reaches the decision two cycles after it arrives,
one cycle later than a release, which acts on the flops at once.

A head enters either VC of the local link as soon as the VC has one credit,
so it can follow the previous tail in the next cycle. Routers keep adaptive
VCs atomic on their own output ports so that a packet holding escape VCs never
waits behind another packet's tail. A packet in the router's local input holds
no other VC, so that reason does not apply on the local link. An open head
that follows an open packet therefore does not wait for that packet's last
credit, which returns three cycles after the tail is sent (link register,
router stage 1 and buffer read, credit register), and the local router sends
it on the adaptive VC of another productive port or on the escape VC of the
dimension-order port while the previous packet's VC still waits for credits.

The fair share lead of the source (interface specification, Source fair
share) is one 15-bit register in 1/16 cycle. The charge ``n * PERIOD`` of a
head is multiplied out as the head loads into the stage and held, saturated
at the largest lead of 64 epochs, so the send cycle only adds, compares with
the window of that cycle and selects. A saturation at the window of the load
cycle would undercharge a head that waits across a write of a larger
window. The stamp ``t_p + floor(L / 16)`` and the age levels of the stamp and
of the presented birth are formed beside the mode decision, which only
selects between them, and the stamp of a head is held for the body and tail
flits of its packet. The checker rebuilds the lead a cycle late from the heads
on the link and the declared lengths that loaded into the stage. It checks
the lead against the window, every head's birth against the rule and the
births of body and tail flits against their head.

Router
------

Input unit
~~~~~~~~~~

Each of the five input ports has eight VCs of 16 flits in one 1R1W RAM of 128
words behind ``phk_ram_1r1w``. Stage 1 corrects the arriving payload with
SECDED and writes the corrected code word. A double-bit payload error sets the
poison bit in both control copies, which are re-encoded. Both copies of the
control word and of the header are decoded, a copy with a double error is
ignored and the other is used, and both are written re-encoded from the value
used. A single error is counted in either copy, including the copy that is not
used.

The allocator reads only the front flit of each VC, and of a head only its
type, route, ordered flag and birth epoch. These side fields are not held per
buffered flit in flops. Each VC keeps the side fields of its three oldest
unsent flits in registers, and a second 1R1W RAM per input port, written with
the flit at the same address, holds the side fields of every buffered flit. A
flit counts as unsent until the allocator grants it, although it stays in the
buffer until stage 3. An arriving flit goes straight into the registers when
fewer than three unsent flits of its VC are ahead of it at the start of the
cycle. When a VC is granted, its registers move up by one, and the side RAM is
read in stage 2 of that slot, beside the buffer read address, for the flit
three places behind the granted one if that flit is held only in the side RAM.
This is one read per input port per cycle, because an input port is granted
at most once per slot. The read data goes into the first register left free,
ahead of an arriving flit, or straight to the front when the VC is granted
again in that cycle, so one VC can send a one-flit packet every cycle. A read
of the address written in the same cycle takes the side fields of the
arriving flit instead of the read data, because the RAM does not forward a
write to a read.

The side RAM word keeps the type and the routing and ordering fields as two
copies with independent check bits, as the flit does, and is corrected when
it is read, so a double-bit error in the side RAM neither misroutes nor merges
packets. Each of the three side registers of a VC keeps the age of its flit
as a 12-bit count of the epochs since birth, ``elapsed_q`` at the front and
``count_q`` behind it, in place of a birth epoch. The count is registered a
cycle ahead and steps once per epoch. It stops at 2047, and a count in the top
128 epochs of its range (a birth ahead of the clock) steps through zero. The
level is the count, or 0 while the count is in the top 128 epochs. A flit that
enters the registers from the link or the side RAM gets its count from its
birth epoch, and a flit that moves up takes the count of the register it
leaves, so a flit held in the registers never wraps, however long the flits in
front of it wait. A head arriving into an empty VC requests in that cycle with
the ``level`` field of the link.

A flit held only in the side RAM has no count, and its birth epoch wraps every
4096 epochs. Two bits of its link level are therefore written beside the
birth. With ``arrived_top`` the count is 2047 whatever the birth gives. With
``arrived_high`` the flit was at least 1024 epochs old on arrival, so a birth
that reads below 1024 or in the top 128 epochs has wrapped once, and the count
is 2047 as well.

The side RAM data arrives one cycle after the flit has moved to two places
behind its front when the read comes from the second iteration, and two cycles
after when it comes from the first, because that read is issued a cycle after
the grant. The count is due from the cycle of the move, so the input unit
records the iteration of each side RAM read (``side_late_q``). When an epoch
step falls between the move and the cycle for which the count is taken, and
the count from the birth has just left 2047 at that step (3,968 epochs, or a
wrapped 1,024 with ``arrived_high``), the count is set to 2047. A flit that
arrived below 2047 therefore takes a wrapped birth for its count only when its
age has reached 3,968 epochs (arrival level below 1024) or 5,120 epochs (1024
to 2046) by the first cycle in which it is two places behind its front. The
shortest such wait in the side RAM is 2,945 epoch steps (just over 47,104
cycles), for a flit that arrived at level 1023. The first of these limits and
the start of the band are both derived from ``AGE_BAND_W`` (7). The count steppers replace
the birth subtractor of every VC front. The age adds three flops per input
port, 15 per router, which are the two arrival bits in the register that holds
the forwarded arriving side fields and ``side_late_q``.

================  ====  =======================================================
Field             Bits  Content
================  ====  =======================================================
``arrived_top``   1     the link level of the flit was 2047
``arrived_high``  1     the link level of the flit was 1024 or more
``side_a``        12    type, ordered flag and route (7 data bits), first copy
``side_b``        12    the same fields, second copy
``counted``       1     the arrival of the flit already reported an ECC event
``birth``         12    birth epoch of the flit as it arrived, charged or
                        stand-in
================  ====  =======================================================

The side word is 39 bits, and the side RAM of each input port holds 128 of
them in one ``fakeregfile_128x64`` macro, which the RAM wrapper takes because
its area is below that of four 32-word macros. The upper 25 bits of the macro
are not used.
Errors found in a side word are reported like errors in the flit's own copies,
but only when ``counted`` is clear, so a flit is counted at most once. The
route and ordered flag of a body flit are stored as zero. The three side
registers of a VC and their count are the only per-flit state in flops.

Routing
~~~~~~~

Routing is lookahead. The ``route`` field of an arriving head already holds
the remaining direction at this router, so the productive ports
(``route_productive``) and the dimension-order port (``route_xy_port``) are
known in stage 1. When the head is sent out of port ``p``, the router writes
the route at the neighbour in direction ``p`` into both header copies, and the
local output gets none in both dimensions. An open or reserved head requests
the adaptive VC of its class on each productive port and the escape VC of its
class on the dimension-order port. An ordered head requests only the escape VC
on the dimension-order port. ``xy_only`` reduces the productive set to the
dimension-order port.

Allocation
~~~~~~~~~~

VC allocation returns, for each head, every free candidate output VC, as the
first reference document describes (A Priority Supporting Adaptive Routing
Algorithm in Direct Interconnection Networks, sections 2 and 3). Candidates
are not reserved. The switch allocator runs request, grant and accept over
the physical ports, and the output VC behind the accepted port is allocated in
the same cycle. An adaptive output VC is free when the previous tail has left
and all of its credits are back. An escape output VC is free as soon as the
previous tail has been sent.

The switch allocator is separable and runs two iterations per slot, the first
in stage 1 and the second in stage 2. Each output port grants one requesting
input VC by the four tiers of the interface specification (class 0 in
profile, weighted round robin over classes, oldest head, round robin) in
``phk_switch_arb``, which picks the oldest head of the chosen class with
``phk_switch_age`` (age comparisons made once per pair, round robin among
equal ages). The token bucket, the weighted class pointer, the age levels
and the free-credit sums are registered a cycle ahead. Each input port
accepts one grant in ``phk_switch_accept``, by a ``phk_rr_arb`` over its VCs,
and a head granted two productive ports takes the one with more free credits
summed over its VCs.

The age level counts epochs from the birth epoch, and each output unit adds
``AGE_HOP`` epochs to the birth epoch of every flit it sends with its charged
birth. Oldest-first
alone gives each source a share of a congested port in proportion to the
packets it keeps in flight, and a far source keeps more of them in the
longer chain of buffers behind it, so the far sources of a hot spot take the
largest shares. Round robin alone has the opposite fault and halves a
source's share at every merge. The hop charge takes back part of the travel
time that oldest-first rewards. The output unit subtracts the charge from
its epoch count when it computes the link level, so no adder sits between
the buffer read and the level. The hop charges and the source lead of the
fair share rule can move a birth epoch ahead of the clock by up to 92 epochs
in the 8x8 build, so a difference in the top 128 epochs of the 4096-epoch
range reads as level 0. The switch allocator
compares the levels of every pair of input VCs of a class once, and takes the
reverse order from the same comparison.

A flit whose front level is 2047 when it is granted keeps that level at the
next router. The input unit passes a top flag with the buffer read, the
router regroups it by output port beside the head flag, and the output unit
registers it with the slot. For such a flit the output unit writes level
2047 and a stand-in birth, the epoch of ``now + 1`` (the cycle the flit is on
the link) less 2047, in place of the charged birth. The next input then reads
2047 on the link, and its front count starts at 2047 and stops there. The
stand-in is computed from the tile counter alone, so it adds
only a 2-to-1 mux to the birth and level paths into the link register. The
flag costs one flop per input port and one per output port.

The rest of a packet follows a flit that left at 2047. When such a flit is
not a tail, the input unit sets the front count of its VC to 2047 instead of
computing it from the next birth, and the count then stays at 2047 until the
tail leaves. While the VC is empty between two flits of the packet, the count
is held at 2047 as long as the packet is active, and the front level of a
flit arriving from the link is forced to 2047. The count therefore serves as
the packet flag and no flop is added. In every other empty cycle the count
is cleared, because a stale birth on the link could otherwise read 2047 and
be taken for a held packet.

A head that arrives with the stand-in can wait behind earlier packets in an
escape VC, and ordered packets use escape VCs only. It arrives at level 2047,
so its count in the side registers stops at 2047 and its side word carries
``arrived_top``, and it reads 2047 at its front however long it waited.

Each network output unit applies the escape bound of the source fair share
rule while the ``fair_on`` bit of the configuration is set. The register block
sets the bit when both fields of ``FAIR`` are non-zero, and the tile passes it
to the router beside the other configuration fields. The hop count ``h`` of a
head is the Manhattan distance from the source field of its decoded header to
the neighbour behind the port. It is kept per escape output VC in a 4-bit
register (8x8 build), reset to 0, for the body and tail flits of the packet.
The bound is the epoch of ``now + 1`` plus ``AGE_HOP * h``, and it replaces a
charged birth 1 to 64 epochs after it, the most a lead can give. A flit sent
with the bound is written with level 0.

The header decode already feeds the header encoder on the way to the link
register, so the clamp adds no adder behind it. The lead of the charged birth
over the link epoch is computed from the buffer read and the tile counter
alone, and the decoded source reaches only the hop count and two 12-bit
comparisons of that lead with ``AGE_HOP * h``. The bound itself is the link
epoch plus a term of at most 5 bits. With the bit clear the clamp select is
0, and the birth and level written are those of the design without the rule.

Iteration 2 of slot ``S`` runs in the same cycle as iteration 1 of slot
``S + 1``. Iteration 1 therefore excludes every input VC, output VC and credit
that the overlapping iteration 2 can still take, using the registered stage 1
results, so no output VC is given to two packets and no credit or flit is
spent twice. A checker assertion watches output VC ownership.

Pipeline
~~~~~~~~

=====  ====================================================================
Stage  Work
=====  ====================================================================
1      SECDED correction, buffer and side RAM write, first allocation
       iteration, with a head arriving into an empty VC requesting straight
       from the link register and its ``level`` field
2      second iteration, VC and credit state update, buffer and side RAM
       read address
3      buffer read, crossbar, copy check, route rewrite, age level for the
       next link, output register onto the link
=====  ====================================================================

Credit returns are registered, one per cycle per link, for every flit that
leaves a VC buffer.

Unit wiring
~~~~~~~~~~~

The units of the router meet through the interfaces in the table. An
interface kept per input or output port is an array of five instances, and
the allocators and the crossbar take the whole array. Widths come from the
package and from the ``CLASSES`` parameter of the router, which every router
interface takes. The credit interface also takes ``DEPTH`` for the width of
the credit sum.

=========================  ============  ==================================  ==========================================
Interface                  Instances     Modports                            Content
=========================  ============  ==================================  ==========================================
``phk_router_front_if``    input port    ``unit`` (input unit),              front flit of every VC (valid, head, tail,
                                         ``vc_alloc``, ``switch_alloc``      route, ordered flag, age level) and packet
                                                                             state (active, allocated port and VC kind)
``phk_router_request_if``  one           ``vc_alloc``, ``switch_alloc``      requests and escape kind of every input VC
                                                                             to every output port, and the input and
                                                                             output VCs held back for iteration 2
``phk_router_credit_if``   output port   ``unit`` (output unit),             ``head_free`` and ``has_credit`` of every
                                         ``vc_alloc``, ``switch_alloc``      output VC, registered free-credit sum
``phk_router_grant_if``    input port    ``alloc`` (switch allocator),       grant of each iteration (valid, input VC,
                                         ``unit`` (input unit)               output port, escape kind)
``phk_router_read_if``     input port    ``unit`` (input unit),              buffer read of the slot (output port,
                                         ``crossbar``                        input and output VC, head and top
                                                                             flags) and the flit read a cycle later
``phk_router_slot_if``     output port   ``crossbar``, ``unit`` (output      slot select and the flit from the
                                         unit)                               crossbar, and the copy errors found by
                                                                             the output unit
``phk_router_send_if``     output port   ``unit`` (output unit)              sends of both iterations on the port,
                                                                             with head, tail and source port
``phk_router_ecc_if``      input port    ``unit`` (input unit)               ECC events of the arriving flit and of the
                                                                             side RAM word
=========================  ============  ==================================  ==========================================

The router regroups the grants and buffer reads by output port into
``phk_router_send_if`` and ``phk_router_slot_if`` and counts the events of
``phk_router_ecc_if`` and the copy errors of ``phk_router_slot_if``. It
drives and reads these signals on the interface instances directly, so they
have no modport of their own on the router side.

The input unit and its bound checker use the signals of its interfaces
directly. The output unit, the allocators and the crossbar copy them to local
names at their ports, and the router copies the grants, buffer reads and ECC
events of the input ports into arrays indexed by port. The allocators, the
crossbar and the router loop over ports in procedural code or select a port
by a computed number, and an array of interface instances takes only constant
indices. The coverage and probe binds of the testbenches read the local names
of the output unit and the router.

The route computation inside the VC allocator and the arbiter, accept and age
stages inside the switch allocator (``phk_route_compute``, ``phk_switch_arb``,
``phk_switch_accept``, ``phk_switch_age``) keep flat ports. They are
instantiated per VC, per output port or per input port on slices of the
regrouped arrays, and ``phk_switch_arb`` is also elaborated alone for an
equivalence proof.

Error counting
~~~~~~~~~~~~~~

A router finds copy errors in three places, each at most once per port per
cycle.

================  =========================================  ==================================
Where             Checked                                    Detail
================  =========================================  ==================================
arrival           payload, both control and header copies    input port, VC of the link
side RAM read     both copies of the side fields, unless     input port, VC read
                  the arrival of the flit already counted
buffer read       both control copies, and both header       input port and VC the flit was
                  copies of a head                           read from
================  =========================================  ==================================

The buffer read is checked in stage 3 by the output unit, after the crossbar,
and the flit leaves with both control copies and, on a head, both header
copies re-encoded from the value used, so an error that arose in the buffer is
counted by this router and not again downstream. A control word or head
header lost in both copies sets the poison bit. The payload is passed through
unchecked and a payload error in the buffer is found where the flit is next
written. The buffer word keeps no mark of an error counted at arrival, so a
flit with one error on the link and another in the buffer is counted twice
by the same router.

A payload with a double error keeps its check bits, so every later router
finds the error again. The arrival check therefore counts a payload double
error only when the decoded control word of the flit has the poison bit
clear. The gate adds one level to the arrival flags, which are registered
before they are counted, and none to the allocation path.

The arrival flags and the buffer read flags are registered before they are
counted, so neither the link decode nor the crossbar path carries the sums.
Up to 15 events of one counter can meet in one cycle while an increment
carries at most 7. Each of ``ECC_CORRECTED``, ``ECC_UNCORRECTED`` and
``HDR_REPAIRS`` therefore has a 6-bit backlog that takes the excess and is
added in the following cycles, which keeps the counters exact unless 63 events
are waiting. The router reports one event per cycle, choosing a double error
over a copy repair over a single error, then the lowest port, then an arrival
over a side RAM word over a buffer read.

Egress
------

The egress is built from the landing buffers (``phk_egress_landing``), the
head decision (``phk_egress_decide``), the writer, the page list, the
descriptor tables, the ready FIFO, the reader and the output stage. The ready
FIFO and the acknowledgement queue belong to the decision unit, which drives
the acknowledgement port of the egress. The units meet through the interfaces
in the table. The configuration fields, the error reports and the page list
signals stay flat ports.

=============================  ====================================  ==========================================
Interface                      Modports                              Content
=============================  ====================================  ==========================================
``phk_egress_heads_if``        ``landing``, ``decide``, ``writer``   front two entries of every landing VC,
                                                                     and the head on the link with its VC
``phk_egress_admit_if``        ``decide``, ``writer``                taken head (VC, descriptor, store or
                                                                     drop), and the idle and lookahead flags
                                                                     of every landing VC
``phk_egress_init_if``         ``decide``, ``tables``                static descriptor word written at the
                                                                     decision
``phk_egress_ready_if``        ``queue`` (decision), ``reader``,     ready FIFO head, empty flag, pop and
                               ``tables``                            count, and the entry behind the head
``phk_egress_retire_if``       ``reader``, ``decide``                descriptor, region pages, slot and
                                                                     release acknowledgement of a retired
                                                                     packet, the slot class query and the
                                                                     acknowledgement room
``phk_egress_port_if``         ``decide``, ``output_stage``          bypass valid and beat, head wait, and the
                                                                     idle, flit and discard state of the port
``phk_egress_progress_if``     ``tx`` (writer), ``rx``               progress word of each stored flit
``phk_egress_lookup_if``       ``reader``, ``tables``                table words of the reader's next packet
``phk_egress_read_if``         ``tx`` (reader), ``rx`` (output)      store read with its side fields and data,
                                                                     and the beat room, discard state and
                                                                     store idle flag
=============================  ====================================  ==========================================

The landing payload reaches the store and the bypass beat in ``phk_egress``
itself, so it crosses no port of the writer or the decision unit. The bypass
beat takes its data from the arrival payload and its side fields from the
arrival entry.

Landing buffers
~~~~~~~~~~~~~~~

The router's local output feeds eight landing VCs of 16 flits each through
the same link protocol, and the egress returns credits as flits leave them.
The landing buffers and the store are SECDED protected.

A landed flit is corrected and split in two. Its payload is written on every
arrival into the payload RAM, one 1R1W RAM of 128 words addressed by VC and
slot. Its control and header fields go to one of three front registers of its
VC, or to the side RAM behind them when the front is full, and the side RAM
keeps those fields as two coded copies. The decision stage and the writer see
only the front registers. When the writer pops a flit it reads the payload, so
the payload reaches the store a cycle after the pop, corrected on the way.

A payload double error is counted at the landing input or at the payload read
only on a flit whose poison bit is clear, as in the routers. The payload read
takes the poison bit from the front register of the popped flit. A payload
with a double error goes to the store with check bits computed from the
received data, the same sums the decoder forms, so the store read finds only
errors that arose in the store. The double error flag selects them, which
adds one multiplexer to the path from the payload RAM to the store. The
writer adds a double error found at the payload read to the progress word of
the flit, which is written in the same cycle, and to the error of the later
flits of the packet, so the packet leaves with its error flag.

Head decision
~~~~~~~~~~~~~

All heads pass one decision stage, one per cycle, which reads the expected
number per source and class and the reserved slot table, with the previous
decision forwarded. A reserved head is written into its source's slot. An
in-order head is admitted when the in-order region has pages for its declared
length and one of the 64 in-order descriptors is free. Among the waiting
in-order heads the class tiers below choose a class, and within the class the
head that reached the front of its landing VC first is taken. The chosen head
is held until it is admitted, and pages freed while it does not fit are kept
for it. An admitted in-order head, or a slot holding the
expected number, is appended to the ready FIFO, the expected number advances,
and a sequenced acknowledgement is queued. The slot of the flow is checked
after every append, every retirement and every slot write. A reserved head
that is not yet expected is written into its slot in discard too. A slot
appended while the port is in discard gets a ready FIFO entry marked for
dropping, so the reader retires the packet, frees its pages and sends its
release even if the port has left discard by then. An unreserved head that
does not carry the expected number fires an assertion and is reported as a
protocol error.

The expected numbers are held in RAM, so a head cannot read its own entry in
the cycle of its decision. Two protected RAMs (``phk_ram_ecc``, each itself
two copies with SECDED) of ``NODES * 4`` words hold the same numbers, and a
flag per flow in flops, cleared at reset, says whether the flow has an entry
yet (a flow without one expects 0). Every decision writes both RAMs a cycle
later, from registers, to keep the SECDED encoder off the decision path, and
every read forwards the writes that have not reached the RAM yet. The
selection RAM is read every cycle, so its errors are counted only in a
reserved decision that uses the word from RAM, and those of the check RAM in
the cycle after an open or ordered decision.

=========================  ===============================================================
Head                       Expected number in the decision
=========================  ===============================================================
open or ordered            its own sequence number, which the admission rules make the
                           expected one; the second copy is read in the decision and
                           compared a cycle later, with the write of the decision before
                           forwarded, which raises the protocol error
reserved                   first copy, read in the cycle before for the head chosen then,
                           with the writes of that cycle and the cycle before forwarded,
                           the newer first, when they name the same flow
=========================  ===============================================================

A selection register names one reserved head waiting at the front of its VC,
and it is kept until that head is decided. Both the kept head and the next
candidate of a round-robin arbiter are looked up every cycle, and the
decision picks one, so a reserved head can follow another in the next cycle.
A reserved head is only decided from the selection register, so its number is
compared with the expected one before the decision picks a head.
A reserved head therefore waits at least two cycles in its landing buffer,
and it is never decided straight off the link. In discard the reserved heads
leave through the selection too. A predecessor appended one cycle before the
reserved head's decision is seen through the newer forwarded write, two
cycles before through the older one and, three or more cycles before, through
the RAM. An unreserved head that breaks the rule still
moves its flow's expected number past its own. The reserved slot table stays
in flops because the append of every in-order head checks the slot of its own
source. The cycle-level ordering model still reads the expected number in the
decision cycle, so the read a cycle ahead is checked by the egress tests
(``reserved_after_append`` sweeps the reserved decision across the cycles
after its predecessor's append) and not by the model.

Class tiers
~~~~~~~~~~~

At a loaded port the store and the landing VCs set the pace, not the router.
The in-order region fills with admitted packets, the heads that do not fit
wait at the front of their landing VCs, and the router's local output can only
send on the VCs that the egress drains. The class of each admitted packet
therefore decides the port's flit slots, because packets leave the ready FIFO
in admission order. The egress applies the tiers of the interface
specification when it chooses a waiting in-order head, counting whole packets
by their declared length.

The class 0 bucket gains ``C0_RATE / 256`` flit for every flit sent on the
port, up to ``C0_BURST`` flits, and starts full after reset. A class 0 head is
in profile when the bucket holds its declared length, or when the bucket is
full and the packet is longer than the burst. An in-profile head is chosen
first and its length is taken from the bucket, which may go negative. A class
0 head chosen by the round robin is also charged to the bucket when the
bucket holds it, so the gain is not lost while class 0 waits for its turn.

Otherwise each class has a quota in flits. The requesting classes with a
positive quota are served in round-robin order from a pointer, and the pointer
stays on a class until its quota is spent. The declared length of the chosen
head is taken from the quota of its class, so a long packet leaves a debt.
When no requesting class has a positive quota, every quota gains its class
weight, up to the weight. A class of weight 0 therefore never gains quota and
is chosen only when no class of nonzero weight requests, by the same pointer.

A class requests when one of its two landing VCs holds a waiting in-order
head. While at least 16 pages of the in-order region are in use, a class also
requests while either of its landing VCs is writing a packet or holds flits,
and a chosen class without a waiting head is held until its next head lands or
its landing VCs run empty. Most landing VCs of a loaded port are busy with
admitted packets, so the favoured class would otherwise seldom have a head
waiting at the moment of the decision, and the store holds enough work for the
port meanwhile. Class 0 is treated the same way in the first tier. While one
of its landing VCs is busy and the bucket is above zero it is chosen in
profile and held, and its next head is charged to the bucket whatever its
length, so the debt stays under one packet. A class 0 head in profile is also
taken while another class waits for its next head. In the same state a refill
that leaves every requesting class without quota uses the decision cycle
without choosing, which keeps the shares exact when packets are longer than
the weights. Below 16 pages a refill always chooses, so an idle port never
waits for quota.

Each decision is charged to the bucket or the quota in the next cycle, which
keeps the adders off the decision path. The full flag of the bucket and the flags of nonzero
weight are registered from the configuration, so a new ``C0_BURST`` or
``CLASS_WEIGHT`` reaches the decision a cycle later. The bucket is not used in the cycle
after a class 0 charge. A quota can be overdrawn by one packet in that cycle,
and the debt is carried into the next round. Reserved heads and heads taken
straight off the link are charged to the quota of their class. Heads retired
in discard are not charged.

A 288-flit packet leaves its class in debt for many rounds, and its next head
waits until the other classes have been served for those rounds. With a high
``C0_RATE`` and class 0 backlogged this wait is several drains of the store
(3,851 cycles at ``C0_RATE`` 192 in egress ``large_head_class0_priority``,
``make test``), so such heads are bounded by the progress bound of the
interface specification and not by a store drain.

==================  ===========================================================
State               Content
==================  ===========================================================
bucket              22-bit signed, 1/256 flit
quota               12 bits signed per class, flits, never below -1024
pointer             class the weighted round robin serves next
hold                chosen class and whether it was chosen in profile
==================  ===========================================================

Store
~~~~~

The store is 1024 flits in 256 pages of 4 flits, with ``res_pages(NODES)``
pages per other source as its reserved slot and the remaining
``inorder_pages(NODES)`` pages as the in-order region, managed by a free
list. It writes one flit and reads one flit every cycle. The reader keeps off
the newest flit of a writer progress word for one cycle, because that flit
is written to the store in the same cycle. Because the ASAP7
one-port macros cannot read and write in one cycle, the wrapper builds it from
1R1W register files or from one-port banks with writes steered away from the
bank being read.

Output
~~~~~~

Packets leave the ready FIFO in order and are sent cut-through, so a frame
may pause when its flits are still arriving. The descriptor fields are held
in two protected RAMs (``phk_ram_ecc``), one written when a head is admitted
(declared pages, source, class) and one with every writer progress word (first and last page,
flits written, tail seen, error, error tail). Both are read a cycle ahead for
the entry that will head the ready FIFO, with the write of the cycle before
forwarded, and a flag per descriptor in flops says whether its progress word
is valid yet. The read address comes only from entries the FIFO already
holds, which keeps the head decision off it. A head pushed into an empty FIFO
was initialized in the cycle of its push, so its static word comes from the
forwarded write and its progress word is still empty, and the reader takes it
at once. The one exception is a promoted reserved slot pushed alone during
discard, which the reader takes a cycle later, after its read. The same words are read again while a head waits, so their
errors are counted only in the cycle the reader takes the packet, and only
for words that did not come from the forwarded write. When the ready FIFO is empty and the output is idle, an in-order
head decided in its arrival cycle goes from the link to the output register
in the next cycle while the store is written in parallel. A head decided from
its front register goes through the store, because its payload is in the
payload RAM. The
output sets TUSER from the header and the error flag from the control word
of any flit of the packet (error tail or poison).

The reader frees the descriptor or slot of a packet, returns its last pages
and queues its release in the cycle it reads the last flit from the store.
Store reads return into a beat queue of ``BEAT_DEPTH`` (4) beats ahead of the
output register, and a read is issued only while the queue and the read in
flight hold fewer than 4 beats. At most 5 beats therefore wait behind the
store, and with one-beat frames a stopped sink holds 5 packets whose
descriptors are already free.

Lost descriptor words
~~~~~~~~~~~~~~~~~~~~~

Beside its two tables the descriptor unit keeps a loss record, which is used
only when a table word is lost in both copies. The record is held in two more
1R1W wrappers with SECDED check bits in one copy, and it is read at the
lookup address in the same cycle as the tables, so it arrives with the table
words.

==============  ===================================  ===================  =========================
RAM             Word                                 Written              Macros at 8x8
==============  ===================================  ===================  =========================
``u_declared``  declared page count, per in-order    when the head is     2 ``fakeregfile_32x46``
                descriptor (64 words of 13 bits)     admitted
``u_chain``     first and last page, per descriptor  with every progress  1 ``fakeregfile_128x64``
                (128 words of 22 bits at 8x8)        word
==============  ===================================  ===================  =========================

The record needs no forwarding. A record word is used only when its table
word came from the RAM, and that already rules out a write of the descriptor
in the read cycle or in the take cycle. A single-bit error in the record is
corrected by its decoder. It is neither counted nor written back, because the
word is read for one retirement only and the next init or progress write of
the descriptor replaces it. A double-bit error in the record word that a
retirement uses has no outcome of its own (the interface specification leaves
it unspecified), and the checker stops at such a read. The RAM wrappers flag
the lost read in the cycle the reader takes the packet, and the reader then
retires the packet without reading it.

==================  ============================================================
Word lost           Retirement
==================  ============================================================
static only         abandoned as a dropped entry, with the chain taken from the
                    progress word and the region share from the record, one cycle
progress            writer stopped in the first cycle, then the chain walked from
                    the first page of the record to its last, one page returned
                    per cycle, region share and descriptor with the last page
==================  ============================================================

The walk uses the page lookup of the reader, which is idle because nothing is
read, and takes at most 72 cycles for an in-order packet. A progress word for
the packet in the take cycle replaces the table 3 read, which then counts
nothing and is never taken as lost, and the reader uses the live word. The
packet is then read as usual, or abandoned in one cycle as for a lost static
word when its static word is lost. A progress word that arrives in the
first cycle of the walk moves its last page, so a page linked in the cycle
before the writer stopped is still returned. A reserved packet takes its
source from its slot index and, when the static word is lost, its class from
the slot table of the decision stage, which the release message needs. The
retirement counts in ``TX_DISCARDS`` and raises no event of its own. The
checker holds every page returned by a walk to its owner and asserts that the
last page of the walk is the only page the descriptor still held.

Discard
~~~~~~~

A stall counter counts cycles with TVALID high and TREADY low, and a second
counts the cycles the chosen in-order head has waited for region space. When
either reaches ``stall_limit`` the port enters discard. The reader retires the
interrupted packet and then every entry of the ready FIFO in turn, and frees
their pages. A one-flit packet that took the bypass is the exception, because
its beat with TLAST is already in the output register. Its ready FIFO entry is
marked whole at the decision, and the reader finishes it as delivered once its
progress word arrives, so it is counted once, in ``TX_PACKETS``. Heads that
carry the expected number of their flow are retired from the landing buffers
at line rate without store space, each with its acknowledgements. Reserved
heads that are not yet expected are written into their slots as outside
discard, and packets already in their slots keep their pages until their
numbers become expected. The port leaves discard only when the ready FIFO is
empty and the reader is idle, besides the conditions of the interface
specification for the closing beat. A disabled port is in discard in the same
way.

Acknowledgements
~~~~~~~~~~~~~~~~

The egress queues sequenced acknowledgements and releases and sends one
message per cycle to the acknowledgement mesh, merging a sequenced
acknowledgement and a release for the same packet into ``ACK_BOTH``.

Acknowledgement mesh
--------------------

Each tile has one ``phk_ack_router`` with five ports. Messages are single
``ack_msg_t`` flits routed in XY order on ``dest``, with valid and ready on
every link. Each input port has a small FIFO or skid buffer so that ready is
registered, and each output port chooses by round robin. The local input comes
from the egress and the local output goes to the admission unit, which always
accepts. Because its sinks never wait and its routing is XY, the mesh is free
of deadlock and never depends on the data mesh.

Flow fences
-----------

The table wrapper ``phk_ram_ecc`` reports ``rd_lost`` when both copies of a
word decode with a double error. The admission unit and the egress decision
stage turn such a read into a fence on the one flow that owns the word, a
flag per flow in flops beside the flags that say whether the flow has an
entry. The interface specification (Words lost in both copies) gives the
outcome per table. Both fences act only on paths that already exist, so no
send, acknowledgement or decision takes an extra cycle.

At the admission unit the lost flag of a head read is known in the decision
cycle, in parallel with the mode rules, so a fenced head never reaches the
link register. The head and the rest of its frame leave the stage register at
one flit per cycle without a credit, which keeps the ingress draining, and a
flag marks the flits of the dropped frame. A sequenced acknowledgement of a
fenced flow writes nothing, and its underflow check is masked. The release
part still acts on the reservation flags.

At the egress only the selection read of a reserved head can start a fence.
A lost word in the check read after an open or ordered head is harmless,
because that head writes the word again a cycle later with its own number,
so only the protocol check is masked for that read. The fence flag of the
selected reserved head is read from the registered selection flow, beside
the table read, and a fenced or lost selection is retired at the decision
through the discard path (no store, both acknowledgements in one message).
An open or ordered head of a fenced flow takes the normal in-order path, but
its ready FIFO entry is marked for dropping and it is kept off the bypass, so
the reader retires it as it does a promoted slot in discard and returns its
pages, region share and descriptor. Only a fenced flow marks an in-order entry
for dropping (a promoted slot has a slot descriptor), so the reader reports
such a retirement as ``FLOW_FENCED`` without the start bit. The decision stage
does the same for a head of a fenced flow that it retires. The head that
starts the fence raises ``EGRESS_DROP`` beside the start. The fence flag of
each landing VC head is looked up in parallel with the head selection, which
adds a 256-to-1 multiplexer per VC in the 8x8 build beside the decision path.

A fence at the admission unit starts either at a head or at an
acknowledgement, and both can start in one cycle. The unit reports one event
per cycle, so the start of the acknowledgement goes into a holding register
and is reported in the next cycle ahead of that cycle's events. While the
held start is reported, one new start of that cycle takes its place, the
head's first. The start of an acknowledgement is lost only when a head and an
acknowledgement start fences in each of two consecutive cycles, which needs
four words lost in both copies, and its flow is named by its next dropped
frame.

A head or acknowledgement that finds its word lost is not retried from the
other reader's RAM. The acknowledgement sink always accepts, so an
acknowledgement cannot be held while its RAM port is lent to a head, and a
held acknowledgement would need a second register stage and its own
forwarding from the two writes before it. A head could be held, but the copy
in the acknowledgement RAM is only free in a cycle without an arriving
acknowledgement, which bounds the wait only by the acknowledgement traffic,
and table 0 carries the sequence number, which only the head RAM holds. A
word is therefore lost when both copies in its reader's RAM are damaged.

Software needs to know when a fenced flow has drained before it resets it.
The sequence number and counts of a flow fenced at the source are the lost
word, so no drain status can be built from them. Four ways were weighed.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Condition
     - Cost
     - Drawback
   * - count of outstanding packets per flow at the source
     - 256 counters of 9 bits per tile in the 8x8 build (255 ordered
       packets and one reserved packet), 2,304 flops
     - too large for the admission unit
   * - count per destination at the source
     - 64 counters of 10 bits per tile, one increment and one decrement per
       cycle
     - the other classes from the source to that destination must be
       stopped while the flow drains
   * - count per source tile
     - one counter
     - every flow of the source must be stopped
   * - wait after the flow is stopped, from the progress bound
     - no hardware
     - the wait grows with ``Y``, ``R`` and ``S``, which software cannot see
       for the traffic of other sources, so no finite worst case holds while
       other flows run

The count per destination is used. An acknowledgement is counted once it has
been checked, so an unexpected acknowledgement of an unfenced flow leaves the
count alone. A flow reset while packets to its destination are in flight is
the exception. The acknowledgements of those packets meet counts of 0 and are
unexpected, but each still settles a packet, so the reset marks the flow
(``reset_owed``) and its unexpected acknowledgements are counted until the
count of the destination is zero with no send on its way into it. Without the
mark a reset issued without the fence would hold ``DRAINED`` of that
destination at 0 for every class. A count at zero does not fall, because an
unexpected acknowledgement of a fenced flow cannot be told from an expected
one. Each class can have 255 ordered packets outstanding to a destination, and
the destination one reserved packet, so 1,021 packets fit in 10 bits.

Each count takes its events from the second register after them, the send
from ``send_last_flow`` and the checked acknowledgement from
``settle_last_dest``. A count therefore rises two cycles after a head to its
destination is sent and falls three cycles after a sequenced acknowledgement
from it arrives. Its zero flag drives ``DRAINED`` directly, which gives the
same timing at the port as a register of zero flags behind counts that take
their events a cycle earlier. The tile statistics block returns the flags on
two extra indexes of its read bus (16 and 17), which the register block maps
to ``DRAINED``.

A count is not kept in binary. It steps through the 1,024 states of a 10-bit
shift register whose feedback is that of x^10 + x^7 + 1, with the all-zero
state put in after ``10'h200`` by a term that tests the other nine bits for
zero. A step up shifts the bits towards the top and a step down towards the
bottom, each with one new bit, so no count needs a carry chain. The sequence
has every state once, so a count wraps after 1,024 steps as a binary count
does, and zero is the all-zero state. Each bit is an and-or of the bit below,
the bit above and itself, picked by the up, down and hold selects of its
count, and the reset clears the selects instead of the bits. The counts are
placed in a module of their own (``phk_admit_drain``) that synthesis keeps as
a level of hierarchy. With the selects as module inputs most bits map to a
single and-or cell, while the same counts flat in the admission unit take
about 1,800 cells more.
The admission checker keeps a binary count beside each one and asserts that
the two are zero in the same cycles.

The first form of the counts, with a binary adder per count and a register of
zero flags, cost the admission unit 716 flops and about 6,100 cells at 8x8
sizes, against 13,925 cells and 1,871 flops without them. Two shared adders
with a multiplexer per count came out larger, at 22,519 cells. The table gives
``make synth BLOCK=admit`` for the three forms on the same flow. Cells and
registers include the 16 RAM macros, and the cells of the last form include
the drain module. The slack is
that of the worst setup path at the slow corner before placement, which starts
at the read data of the sent-head RAM in every form.

=====================================  ======  =========  ==========  =========
Drain counts                           Cells   Registers  Area (um2)  WC setup
=====================================  ======  =========  ==========  =========
binary adders, register of zero flags  20,276  2,663      7,069       +819 ps
shift-register states, flat            19,702  2,600      6,989       +835 ps
shift-register states, own module      17,912  2,600      6,884       +890 ps
=====================================  ======  =========  ==========  =========

In the tile (``make synth BLOCK=node``) the last form gives the admission
unit 18,042 cells, 2,233 of them in the drain module, and +869 ps of setup
slack at the slow corner into its registers. The tile table of the synthesis
results (Tile by unit) gives 20,814 cells for the first form. The whole tile
comes to 222,574 cells, so it still misses its budget of 200,000 cells.

``FLOW_FENCE`` travels as a second one-cycle command in the configuration
word, the fence bit of ``cfg.flow_reset`` with the valid bit low, so the
egress, which acts only on the valid bit, ignores it. Only the egress checker
reads it, to tell a reset made in the procedure from one made without the
fence. The source tile sets the fence flag of the flow. The register block
holds a ``DRAINED`` read back until 8 cycles after the last ``FLOW_FENCE``
write, so the status it returns was sampled after the fence took effect and no
packet of the fenced flow can be sent after it.

``FLOW_RESET`` travels to the tiles as a one-cycle command in the
configuration word (``cfg.flow_reset``). The source tile clears the entry
flags and the fence of the flow, and the destination tile clears the
expected-number flag and its fence, so both ends read the flow as after reset
and a damaged word stays hidden until the flow writes it again. No RAM port is
taken for the reset.

A head that enters the stage in the cycle of the reset reads the entry flags
of that cycle, so the unit clears its registered flags for a head and an
acknowledgement of the reset flow. The head then starts the flow at sequence
number 0.

Words of the flow that were decided before the reset and are still held in
registers are dropped in the reset cycle. These are the two send writes and
the two acknowledged writes, each with its forwarding, and the entry of a head
of the flow that waits in the stage, which is cleared to the values after
reset. A waiting head is then decided as a fresh head of the reset flow would
be, and does not wait for acknowledgements that can no longer reach its
counts. A head sent in the reset cycle keeps its old number, and its send
write is dropped.

A lost descriptor word (tables 2 and 3) fences nothing. The reader retires
its packet as described under Lost descriptor words.

Register block
--------------

``phk_csr`` decodes APB accesses, holds the global registers and fans the
configuration out to every tile through registers, so a write reaches every
tile within a few cycles. Counter reads go to the addressed tile over a
pipelined read bus, one request per tile outstanding, and PREADY waits for
the data. Each tile reports which error kinds it saw in a cycle and its first
event. The block sets the sticky status bits, captures the report of the
lowest node into the error log when it is armed, counts reports in
``ERR_LOG1`` and drives ``irq`` from a register.

Primitives
----------

=====================  ================================================================
Module                 Function
=====================  ================================================================
``phk_secded_enc``     systematic extended Hamming encoder, code ``{check, data}``
``phk_secded_dec``     decoder with corrected data and code, single and double flags
``phk_dual_select``    picks the usable one of two coded copies and reports repairs
``phk_rr_arb``         round-robin arbiter, pointer moves past the grant on update
``phk_age_arb``        highest level wins, round robin among equals, pointer moves past the grant on update
``phk_fifo``           show-ahead FIFO in flops
``phk_skid``           skid buffer with registered ready at full throughput
``phk_ram_1r1w``       1R1W RAM wrapper, read data the cycle after the read
``phk_ram_1p``         one-port RAM wrapper, read data the cycle after the read
=====================  ================================================================

Every array over 4,096 bits sits behind a RAM wrapper, which maps it to the
platform macros in synthesis and to a behavioural model in simulation. A
smaller table can be put behind the wrapper with ``FLOP_MAX_BITS`` set to 0,
which asks the ASAP7 version for a macro (the egress descriptor and expected
number tables and the loss record). The behavioural model ignores the parameter.
