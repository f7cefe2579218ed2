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
``phk_admit``           sequence numbers, routing mode, held space, injection
``phk_router``          five-port VC router
``phk_egress``          landing buffers, reorder store, AXI4-Stream master, discard
``phk_ack_router``      one node of the acknowledgement mesh
``phk_csr``             APB registers, configuration fan-out, counters, error log
``phk_reset_guard``     settling flags of the flow reset guard, one per destination
primitives              SECDED, dual-copy select, arbiters, FIFO, skid, RAM wrappers
======================  ===============================================================

Each unit has its own directory under ``rtl`` with a file list, and
``rtl/phk.f`` lists the whole design.

Units meet through SystemVerilog interfaces with modports: ``phk_link_if``
for flits and credits, ``phk_inject_if`` from ingress to admission,
``phk_space_if`` for acknowledgements and space messages, ``phk_axis_if``
for the streams, ``phk_stat_if`` for counter increments and error events,
``phk_csr_if`` from the register block to each tile and ``phk_apb_if`` for
the bus. The units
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
the merge of its units' error events into one report per cycle (lowest
kind first) for the register block, and the reset guard of its flows as a
source (see Register block).

The zero-load latency through a tile chain is built up as follows.

===========================================  ======
Step                                         Cycles
===========================================  ======
ingress, first beat to flit                  1
admission stage and table read               1
admission decision and link register         1
each router on the path, link included       3
egress decision and bypass to the output      2
===========================================  ======

A packet crossing ``H`` links passes ``H + 1`` routers, which gives
``3*H + 8``.

Reset distribution
------------------

``rst_n`` is registered once in ``phk_fabric`` (``reset_q``). That register
drives the ``rst_n`` port of every tile and, through a second register
(``csr_reset_q``), the register block, which therefore leaves reset with the
tiles and never takes an error report or a read answer from a tile still in
reset. Each tile registers its ``rst_n`` again, once for each of its seven units
and once for its own entry register and ``now``, and each of these registers is
the reset of what it drives. A reset net thus runs either across the fabric
from ``reset_q`` to the tiles, which the fabric run times, or from a tile's
register into one unit, which the layout of that unit times from its ``rst_n``
port. The eight registers of a tile carry the ``keep`` attribute, because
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

The admission unit (``phk_admit``) takes one flit per cycle from the ingress
into a stage register and decides it in the next cycle. A head is decided
against two kinds of state: the flow words in the state tables (next sequence
number, sent count and acknowledged count) and the space held at its
destination, kept in flops per destination. A head is sent when the free
space at its destination covers its cost, open when nothing of its flow is
outstanding and ordered otherwise. The mode only chooses the VC.

Space state
~~~~~~~~~~~

=================  =====  ===================================================
Register           Bits   Content, per destination
=================  =====  ===================================================
``lease_q``        8      pages granted from the pool and not returned
``used_q``         9      cost of packets sent and not acknowledged
``asked_q``        1      request outstanding, from its decision to its grant
``give_q``         8      pages returned and not yet sent in a RETURN
``ask_q``          1      REQUEST waiting to be sent
``need_q``         8      pages of that request
``ask_cls_q``      2      class of that request
``pick_q``         1      destination picked for the next message
=================  =====  ===================================================

Free space is ``share + lease - used``, with ``share_pages(NODES)`` for other
destinations and ``OWN_SHARE_PAGES`` for the own port. ``DRAINED`` bit ``d``
is ``used_q[d] == 0`` straight from the flops, one cycle after a send or an
acknowledgement.

The unit takes at most one message per cycle, registers it, and applies it
in the next cycle. A message to a destination other than that of the staged
head goes through one shared update: the state of its origin is read through
a 64-to-1 mux, the message is applied (an ACK takes its pages from ``used``,
a GRANT adds to ``lease`` and clears ``asked``), and a wanted ACK or a RECALL
then returns ``min(lease, free)`` into ``give_q``. The result is written back
to the origin by decode. A message from the destination of the staged head is
applied to the head's copy instead, after the decision (see below). The
unit keeps a lease while no message asks for it, so a stream that comes back
to a destination finds its holding there.

Decision
~~~~~~~~

The staged head keeps a copy of the space at its destination in registers
(``head_lease_q``, ``head_used_q``, ``head_free_q``, ``head_asked_q``, for the
destination ``space_dest_q``). The copy is loaded a cycle ahead, when a head
to another destination enters the stage, from the state after the message of
that cycle. The decision of that cycle is at another destination, so it does
not reach the load. Otherwise the copy follows its destination on its own,
with the decision and then the message of each cycle applied to it.

The decision compares ``head_free_q`` with the cost registered at load, so no
64-way structure lies in series with it. A head that fits goes when its VC
has a credit. When no request is outstanding at the destination, a request
is made in two cases:

* the head does not fit, and ``free + POOL - lease`` covers its cost
* the head is sent and leaves less free space than its cost, and
  ``free + POOL - lease`` counted after the send still covers that cost

The request first returns ``min(lease, free)`` and then asks for
``min(72, POOL - lease, max(cost - free, share + lease))`` pages, counted
after the send and the return, with the class of the head. ``SPACE_REQUESTS``
counts the requests. A head that no grant could cover makes no request and
waits for the acknowledgements of the packets before it. A head that does
not fit counts once in ``ADMIT_WAITS``.

The outcomes of the decision (wait, wait and ask, send, send and ask, fit and
wait for a credit) are each worked out with the message of the cycle applied
after them, and the decision only selects one. The credit and the flow words
from the tables, which arrive late, therefore pass only that select. An ACK,
GRANT or RECALL of the cycle sees the change made by the decision, so a head
that fits is sent before a return of the same cycle, and a grant that covers
a waiting head is used in the next cycle before any later message of that
destination. When the head fits but waits for a credit, a wanted ACK or a
RECALL returns only the free lease beyond its cost, so that the granted
pages stay with the head.

The state update decodes ``space_dest_q`` and takes ``lease``, ``used`` and
``asked`` of that destination and its return from the copy, the origin of
the message from the shared update, and holds every other destination.

Outgoing messages
~~~~~~~~~~~~~~~~~

The unit sends REQUEST and RETURN on ``space_out``. The queue is held in
place per destination: all returns at a destination are merged into
``give_q``, and a destination holds at most one REQUEST, because a request is
made only while ``asked_q`` is clear and ``asked_q`` stays set until the grant.
At most ``2 * NODES`` messages (128 in the 8x8 build) wait at any time, and
each counter is bounded, ``give_q`` by the pool size because its pages come
from the lease, so the queue can never overflow.

The send takes two cycles. A round-robin arbiter over the destinations with
something pending registers its choice in ``pick_q``, and in the next cycle
the output register loads the RETURN of that destination when ``give_q`` is
not 0, otherwise its REQUEST, and clears what it sent. The counts are read in
the send cycle, so pages returned after the pick go out in the same RETURN.
A decision writes its return and its request in the same cycle, so its
RETURN always goes ahead of its REQUEST. A picked destination stays pending
until it is sent, because only the send clears its counts. It is therefore
left out of the next choice, unless a REQUEST remains behind the RETURN being
sent, so one message per cycle can leave. The pick is held while
``space_out`` is stalled. A message made by a decision is valid on
``space_out`` three cycles after the decision. Incoming messages are
always accepted (``space_in.ready`` is 1), and no update on the receive side
depends on ``space_out``, so the receive side never waits for the send side.

Flow words and unexpected messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tables are read a cycle ahead for a head at its load and for an ACK at
its arrival, with the writes of the two cycles before forwarded. The sent
table word is the 12-bit sequence number and an 8-bit sent count, and the
acknowledged word an 8-bit count, enough for the at most 65 packets that one
flow can have outstanding.

An ACK is checked in two parts in the cycle after it arrives. Its space part
is applied when ``used``, after the decision of that cycle, covers its pages,
and its flow part when its flow has a packet outstanding. A GRANT is applied
when a request is outstanding after the decision and the lease after the
decision's return stays within the pool. A RECALL is always applied. REQUEST
or RETURN messages, and messages from an origin beyond the mesh, are never
applied. Each unexpected part raises ``PROTOCOL`` with the origin, class, flow
bit, pages bit and the low two bits of the kind.

A word lost in both copies fences its flow in ``fenced_q``. The frames of a
fenced flow are dropped at the stage, a waiting head included, whose request
stays outstanding. Acknowledgements of a fenced flow have their flow part
absorbed and their space part applied. ``FLOW_FENCE`` sets the fence and
``FLOW_RESET`` clears it with the flow's words. A flow reset changes no space
state.

Flow epochs
~~~~~~~~~~~

The epoch of every flow (destination and class) is held in flops
(``epoch_q``), 0 after reset and toggled by a ``FLOW_RESET`` of the flow in
the cycle in which the reset takes effect. The staged head takes the epoch of
its flow at its load (``stage_epoch``), already toggled when a reset of its
flow takes effect in the load cycle, and a reset of its flow while it is
staged toggles the copy for the next cycle. The copy goes into the ``epoch``
bit of the header. A head sent in the reset cycle carries the number and the
epoch from before the reset, so its destination retires it as stale.

Timing
~~~~~~

``make synth BLOCK=admit`` synthesizes the unit alone at 8x8 sizes, with the
table RAMs as ASAP7 macros, and times it against the 2.5 ns clock at both
corners. It gives 36,176 cells, the 16 RAM macros included, and +463 ps of
setup slack at the slow corner before placement.

The slowest path at the slow corner runs from the acknowledged table read
through the ECC decode, the outstanding count, the mode and the VC credit to
the select of the decision's outcomes, and from there through the sum of
``give_q``. Because the message arbiter registers its pick, no path runs from
``give_q`` through the round robin over 64 destinations back into ``give_q``.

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
local output gets none in both dimensions. An open head requests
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
descriptor tables, the reader with its class queues (``phk_egress_reader``,
``phk_egress_classes``), the output stage and the grant unit
(``phk_egress_grant``). The decision unit owns the expected numbers, the
waiting packets, the acknowledgement queue and the message port of the egress.
The units meet through the interfaces in the table. The configuration fields,
the error reports, the page list signals and the grant unit's message, wanted
flag and recall reports stay flat ports.

=============================  ====================================  ==========================================
Interface                      Modports                              Content
=============================  ====================================  ==========================================
``phk_egress_heads_if``        ``landing``, ``decide``, ``writer``   front three entries of every landing VC,
                                                                     and the head on the link with its VC
``phk_egress_admit_if``        ``decide``, ``writer``                taken head (VC, descriptor, store or
                                                                     drop), and the idle, lookahead and
                                                                     leaving flags of every landing VC
``phk_egress_init_if``         ``decide``, ``tables``                static descriptor word written at the
                                                                     decision
``phk_egress_ready_if``        ``decide``, ``reader``, ``tables``    appends of a cycle (decided head and
                                                                     promoted packet) with their classes, and
                                                                     the entry the reader holds next
``phk_egress_retire_if``       ``reader``, ``decide``                descriptor of a packet the reader has
                                                                     delivered or retired
``phk_egress_port_if``         ``decide``, ``output_stage``          bypass capture and valid, bypass beat,
                                                                     and the idle and discard state of the
                                                                     port (the flit flag goes to the reader
                                                                     flat)
``phk_egress_progress_if``     ``tx`` (writer), ``rx``               progress word of each stored flit
``phk_egress_lookup_if``       ``reader``, ``tables``                table words of the reader's next packet
``phk_egress_read_if``         ``tx`` (reader), ``rx`` (output)      store read with its side fields and data,
                                                                     and the beat room, discard state and
                                                                     store idle flag
=============================  ====================================  ==========================================

The landing payload reaches the store and the bypass beat in ``phk_egress``
itself, so it crosses no port of the writer or the decision unit. The bypass
beat takes its data from the arrival payload and its side fields from the
arrival entry, and the output stage keeps it in a register while the head is
decided.

Landing buffers
~~~~~~~~~~~~~~~

The router's local output feeds eight landing VCs of 16 flits each through
the same link protocol, and the egress returns credits as flits leave them.
The landing buffers and the store are SECDED protected.

A landed flit is corrected and split in two. Its payload is written on every
arrival into the payload RAM, one 1R1W RAM of 128 words addressed by VC and
slot. Its control and header fields go to one of four front registers of its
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

Every head passes a selection stage and a decision stage, one head per cycle.
The selection takes a landed head by round robin over the landing VCs, or,
when none waits, the head on the link into an empty VC. It reads the expected
number of the head's flow, and the head is decided in the next cycle. Every
decided head is taken and gets a free descriptor, so the stages never stall.
The checker asserts that a descriptor is always free, which holds because the
space that the sources hold and the pool add up to 256 pages and every packet
costs at least 2.

A landed head can be selected at the front of a VC that is idle in the
writer, or behind the tail of the packet being written when that tail is
first or second in its VC and no decided packet waits behind it. A head
behind a second tail is decided in the cycle in which the writer can pop the
tail, so the writer goes on to the head without a gap, and a head whose tail
is not popped in that cycle waits in the writer as the next packet. One VC of
back-to-back packets of two flits or more thus fills the store at one flit per
cycle (egress ``line_rate_one_vc_short``). Were heads taken only behind a
first tail, each would be decided after the pop of its tail, and one VC of
two-flit packets would run at two flits in three cycles.

The VC of the head under decision is not selected again in that cycle, except
for the head right behind a one-flit head, which is offered in its place. That
head is second in its VC when the VC is idle in the writer, or third when the
head under decision is second behind a tail that the writer pops in the same
cycle (``vc_leaving``). The writer then holds at most one decided packet behind
the one it writes, and one VC alone brings a head to every decision. Four
front registers per VC keep the third entry visible while a refill from the
side RAM is in flight, because a refill reaches the front registers two cycles
after its read.

===========================  ===============================================================
Head                         Outcome at the decision
===========================  ===============================================================
expected                     appended to the ready queue of its class, expected number
                             advances; retired with its acknowledgement in discard
ahead (1 to 2048)            stored in its pages and marked waiting with its descriptor
behind                       retired with its acknowledgement, ``PROTOCOL``
stale, or number held        retired with its acknowledgement, ``PROTOCOL``
fenced flow or lost word     retired with its acknowledgement, a lost word starts the fence
===========================  ===============================================================

A retired head is dropped by the writer as it lands and holds no page. Its
descriptor carries only its acknowledgement.

The checks are made in a fixed order. A head of a fenced flow, or one whose
expected-number read is lost, is retired without further checks. A head
whose ``epoch`` differs from the epoch of its flow is stale. A head whose
number is held by a waiting or due descriptor of its flow, or by the packet
in the promotion register, is retired as behind, so only one packet per
number of a flow is ever appended. Only then is the number compared with the
expected number. A stale head, or one whose number is held, leaves the
expected number unchanged.

The epoch of every flow is held in flops beside the fence flags
(``epoch_q``), 0 after reset and toggled by a flow reset. It is read at the
selection with the expected number (``epoch_read_q``). A reset in the read
cycle toggles the flop only after the read, so the decision applies it from a
register that holds the flow of the reset of the cycle before
(``reset_last_q``). A reset in the decision cycle is not applied, and the
head is judged by the epoch and expected number from before the reset. The
number check compares the flow and number of the head with those of every
waiting or due descriptor, beside the promotion match.

The number of descriptors is the parameter ``DESCS``, 128 in the design. The
layout of the unit alone uses 64 (see Synthesis).

The expected numbers are held in two banks (``phk_ram_ecc``, each of two copies
with SECDED) of ``NODES * 4`` words. The decisions write one bank and the
promotions the other, so a decision and a promotion of another flow can both
advance their flows in one cycle. A flag per flow in flops names the bank of
the newest word, and a second flag, cleared at reset and by a flow reset, says
whether the flow has a word yet (a flow without one expects 0). Both banks are
read at the selected flow, and only the read of the named bank is used and
checked for errors. The writes are made a cycle after their decision from
registers, to keep the SECDED encoder off the decision path, and the decision
forwards the writes of the last two cycles, newest first. A flow reset drops
the forwarded writes of its flow.

A head that is selected straight off the link and found expected while the
queues are empty and the output is idle goes to the output register in the
cycle after its decision, from the beat kept at its selection, while the store
is written in parallel. The table read therefore adds one cycle to the
zero-load latency of the tile.

Promotion
~~~~~~~~~

Each descriptor holds the flow, declared length and sequence number of its
packet, and the waiting, due and flush flags. After the decision of an
expected head, the waiting descriptors are matched against its flow and next
number, and the match is marked due. One promotion register holds the packet
promoted in a cycle. A promoted packet is appended, or appended as a drop
entry in discard, its flow's next number is written to the promotion bank, and
the waiting descriptors are matched against that number too. Its match is
loaded into the promotion register at once, so a chain of one flow is promoted
at one packet per cycle, and any other match is marked due. When no chain
continues, a round-robin arbiter over the due and flush flags loads the next
packet. A promotion waits while a head of its own flow is being decided, so a
decision never meets a number that changes in its cycle, and the head that
then waits is found by the promotion in the next cycle.

A flow reset or a fence start marks every waiting or due descriptor of its
flow for flushing. Flushed packets pass through the promotion register without
advancing the number and are appended as drop entries, so the reader frees
their pages and sends their acknowledgements. A packet that would wait in the
cycle of its flow's reset is flushed with them.

Acknowledgements
~~~~~~~~~~~~~~~~

A descriptor is kept until the acknowledgement of its packet has been sent,
and the acknowledgement queue is a FIFO of descriptors, 128 deep, so it never
overflows. A head retired at its decision and a packet finished by the reader
join it in one cycle, from a push register. The message is built from the
flow and declared length kept with the descriptor (``pages`` is the cost of
the declared length). It takes the wanted flag in the cycle it leaves the
queue, set when the grant unit's chosen request does not fit and the
acknowledgement goes to a source other than the chosen one. One message per
cycle leaves from a register on ``space_out``. When an acknowledgement and a
GRANT or RECALL of the grant unit both wait, they take turns.

The decision unit reports every acknowledgement sent with the wanted flag to
the grant unit in the next cycle, from a register. The grant unit then sets
the recall flag of its source, as a RECALL would, and makes no RECALL to that
source for the same chosen request.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port of the grant unit
     - Direction
     - Meaning
   * - ``wanted``
     - out
     - the chosen request does not fit the pool
   * - ``chosen_source``
     - out
     - source of the chosen request, valid with ``wanted``
   * - ``wanted_sent``
     - in
     - an acknowledgement with the wanted flag left the queue in the cycle
       before
   * - ``wanted_source``
     - in
     - destination of that acknowledgement

Note that a RECALL made in the cycle in which an acknowledgement with the
wanted flag leaves the queue can still go to the same source, because the
report comes one cycle later. That RECALL returns only the pages freed at the
source after the acknowledgement.

One-flit packets at the port rate need the whole message port for their
acknowledgements, so every GRANT and RECALL then costs the port one packet.
When every source sends one-flit packets to the port as fast as its space
allows, the sources keep running short and asking, and the port loses a
packet slot to every grant and recall (egress ``line_rate_hot``). At the port
rate offered by the sources together, no source runs short and the port runs
at one packet per cycle (egress ``line_rate``).

The grant unit takes ``space_in`` directly, and its ``PROTOCOL`` reports join
those of the decision, with the message detail of the interface
specification.

Grant unit
~~~~~~~~~~

The grant unit (``phk_egress_grant``) keeps the pool and the leases of its
port and chooses one request at a time. Its state is in flops.

==========================  =====================================================
State                       Content
==========================  =====================================================
``pool_free_q``             free pages of the pool, the pool size after reset
``lease_q``                 pages leased to each source
``pending_valid_q``,        at most one pending request per source, with its
``pending_cls_q``,          class and need
``pending_need_q``
``summary_any_q``,          per class, whether a request is pending and the
``summary_source_q``,       source and need of the one that round robin picks
``summary_need_q``
``chosen_valid_q``,         the chosen request
``chosen_source_q``,
``chosen_cls_q``,
``chosen_need_q``
``quota_q``                 signed quota of each class, in pages
``class_ptr_q``             class that the weighted round robin serves next
``source_ptr_q``            per class, the source chosen last
``recalled_q``              sources recalled for the chosen request
``grant_valid_q``,          the GRANT or RECALL waiting for the message port
``grant_msg_q``
==========================  =====================================================

A REQUEST is accepted into the pending set when its origin has no request
pending or chosen and its need is 1 to 72 pages, and a RETURN when its pages
do not exceed the lease of its origin. Anything else raises ``PROTOCOL``
from a register in the next cycle. The unit takes ``space_in`` directly and
always accepts.

The choice takes two cycles. Each class picks a source by round robin from
the source after its pointer, and the picks are registered as the summary.
From the summary the class is chosen by the weighted round robin of the
interface specification, and the choice loads the chosen request, clears its
pending flag and charges the need to the quota of its class. While no request
is chosen and no class of nonzero weight with a pending request has quota,
the quotas refill and the summary is held. A refill adds eight weights at
once when eight single refills would still leave every waiting class without
quota, so a choice waits at most 16 refill cycles.

The chosen request is granted when ``pool_free_q`` covers its need and the
message register is free. The grant takes the need from the pool and adds it
to the lease of the source in the same cycle. Leases change only at the
source of the grant and at the origin of a return, so two shared adders serve
every source, and the grant adder also takes a return from the chosen source
in the same cycle. While the chosen request does not fit, ``wanted`` is
asserted and one RECALL per cycle goes to the lowest source that holds lease,
is not the chosen one and is not yet recalled. A grant needs the request to
fit and a recall needs it not to, so the two never compete for the message
register. The recall flags are cleared when the next request is chosen.

Class queues and tiers
~~~~~~~~~~~~~~~~~~~~~~

The reader keeps one ready queue per class and chooses the class of its next
packet by the tiers of the interface specification, counting whole packets by
their declared length. Each queue keeps its append order. The queues are
linked lists threaded through the descriptors, so their storage is one entry
per descriptor whatever the mix of classes.

==================  ===========================================================
State               Content
==================  ===========================================================
front               entry at the head of each class queue (flags, declared
                    length, descriptor)
tail, count         last descriptor and number of entries of each queue
following           per descriptor, the entry queued behind it in its class
staged              the entry the reader takes next, with its table words read
choice              class chosen for the entry after the staged one
bucket              22-bit signed, 1/256 flit
quota               12 bits signed per class, flits, never below -1024
pointer             class the weighted round robin serves next
==================  ===========================================================

An entry holds the bypass, whole, drop and fenced flags, the declared length and
the descriptor. The flops of the queues are one entry for each of the 128
descriptors (20 bits each) and the four fronts, against four queues of 128
entries had each class its own FIFO.

The reader takes the staged entry. The tables read the entry staged for the
next cycle, which comes from the registered choice and the registered fronts
only, so the tier logic is not on the table read address. When the staged
entry is taken, the front of the chosen class moves into the staged register
and the fronts of the queues advance through the following table. One packet
therefore leaves per cycle whatever the sequence of classes, and one-flit
packets of four classes in turn reach the port one per cycle (egress
``class_line_rate``). An append to idle queues goes to the reader straight
from the push register, and a packet promoted in the same cycle, of any class,
is staged when the reader takes the head at once.

The class 0 bucket gains ``C0_RATE / 256`` flit for every flit sent on the
port, up to ``C0_BURST`` flits, and starts full after reset. A class 0 packet
is in profile when the bucket holds its declared length, or when the bucket is
full and the packet is longer than the burst. An in-profile packet is chosen
first and its length is taken from the bucket, which may go negative by less
than one packet. Class 0 out of profile competes in the weighted round robin
without cost to the bucket.

Otherwise each class with a packet queued has a quota in flits. The classes
with a positive quota are served in round-robin order from a pointer, and the
pointer stays on a class until its quota is spent. The declared length of the
chosen packet is taken from the quota of its class, so a long packet leaves a
debt. When no class with a packet waiting at the egress has a positive quota,
every quota gains its class weight, up to the weight, in every cycle and not
only when a class is chosen. A class of weight 0 therefore never gains quota
and is chosen only when no class of nonzero weight has a packet, by the same
pointer. A refill that frees no queued class when the choice is due costs the
choice a cycle while the reader has more than three flits left, which keeps
the shares exact for packets longer than the weights. With fewer flits left
the round robin chooses among the classes of nonzero weight, so the port never
waits for quota.

The next class is chosen only when the reader has at most 4 flits left of its
current and staged packets, so the bucket and the quotas are those of the
moment the packet is needed. Each choice is charged to the bucket or the
quota in the next cycle, which keeps the adders off the choice. A choice in
that cycle sees the bucket less the pending charge and not full, and a quota
can be overdrawn by one packet, the debt carried into the next round. The full
flag of the bucket and the flags of nonzero weight are registered from the
configuration, so a new ``C0_BURST`` or ``CLASS_WEIGHT`` reaches the choice a
cycle later. Packets marked for dropping and packets chosen in discard are not
charged, and in discard the choice goes round the classes without the tiers.

A 288-flit packet leaves its class in debt for many rounds, and its next head
waits until the other classes have been served for those rounds. With a high
``C0_RATE`` and class 0 backlogged this wait is several drains of the store
(egress ``large_head_class0_priority``), so such heads are bounded by the
progress bound of the interface specification and not by a store drain.

Store
~~~~~

The store is 1024 flits in 256 pages of 4 flits, managed by one free list for
every packet. It writes one flit and reads one flit every cycle. The reader
keeps off the newest flit of a writer progress word for one cycle, because that
flit is written to the store in the same cycle. Because the ASAP7 one-port
macros cannot read and write in one cycle, the wrapper builds it from 1R1W
register files or from one-port banks with writes steered away from the bank
being read.

Output
~~~~~~

Packets leave each class queue in order and are sent cut-through, so a frame
may pause when its flits are still arriving. The descriptor fields are held
in two protected RAMs (``phk_ram_ecc``), one written when a head is stored
(declared pages, source, class) and one with every writer progress word
(first and last page, flits written, tail seen, error, error tail). Both are
read a cycle ahead for the entry the reader holds next, with the write of the
cycle before forwarded, and a flag per descriptor in flops says whether its
progress word is valid yet. The read address comes only from registers of the
reader, which keeps the head decision and the tier choice off it. A head
appended to idle queues was initialized in the cycle of its push, so its
static word comes from the forwarded write and its progress word is still
empty, and the reader takes it at once. A promoted packet appended alone to idle
queues is taken a cycle later, after its read. The same words are read again while an entry waits, so
their errors are counted only in the cycle the reader takes the packet, and
only for words that did not come from the forwarded write. The
output sets TUSER from the header and the error flag from the control word
of any flit of the packet (error tail or poison).

The reader returns the last pages of a packet and hands its descriptor to the
acknowledgement queue in the cycle it reads the last flit from the store.
Store reads return into a beat queue of ``BEAT_DEPTH`` (4) beats ahead of the
output register, and a read is issued only while the queue and the read in
flight hold fewer than 4 beats. At most 5 beats therefore wait behind the
store, and with one-beat frames a stopped sink holds 5 packets that are
already acknowledged.

Lost descriptor words
~~~~~~~~~~~~~~~~~~~~~

Beside its two tables the descriptor unit keeps a loss record, the first and
last page of every packet, which is used only when a progress word is lost in
both copies. The record is held in one more 1R1W wrapper (``u_chain``, 128
words of 22 bits, one ``fakeregfile_128x64`` at 8x8) with SECDED check bits in
one copy, written with every progress word and read at the lookup address in
the same cycle as the tables. The cost, source and class of the packet need no
record, because the acknowledgement is built from the fields the decision
unit keeps with the descriptor.

The record needs no forwarding. A record word is used only when its table
word came from the RAM, and that already rules out a write of the descriptor
in the read cycle or in the take cycle. A single-bit error in the record is
corrected by its decoder. It is neither counted nor written back, because the
word is read for one retirement only and the next progress write of the
descriptor replaces it. A double-bit error in the record word that a
retirement uses has no outcome of its own, and the checker stops at such a
read. The RAM wrappers flag the lost read in the cycle the reader takes the
packet, and the reader then retires the packet without reading it.

==================  ============================================================
Word lost           Retirement
==================  ============================================================
static only         abandoned as a dropped entry, with the chain taken from the
                    progress word, one cycle
progress            writer stopped in the first cycle, then the chain walked from
                    the first page of the record to its last, one page returned
                    per cycle, the descriptor handed to the acknowledgement queue
                    with the last page
==================  ============================================================

The walk uses the page lookup of the reader, which is idle because nothing is
read, and takes at most 72 cycles. A progress word for the packet in the take
cycle replaces the table 3 read, which then counts nothing and is never taken
as lost, and the reader uses the live word. A progress word that arrives in
the first cycle of the walk moves its last page, so a page linked in the cycle
before the writer stopped is still returned. The retirement counts in
``TX_DISCARDS`` and raises no event of its own. The checker holds every page
returned by a walk to its owner and asserts that the last page of the walk is
the only page the descriptor still held.

Discard
~~~~~~~

A stall counter counts cycles with TVALID high and TREADY low, and when it
reaches ``stall_limit`` the port enters discard. The reader retires the
interrupted packet and then every entry of the four class queues, one per
cycle, and frees their pages, each with its acknowledgement. A one-flit packet
that took the bypass is the exception, because its beat with TLAST is already
in the output register. Its entry is marked whole at the decision, and the
reader finishes it as delivered once its progress word arrives, so it is
counted once, in ``TX_PACKETS``. Heads that carry the expected number of their
flow are retired at their decision and dropped by the writer as they land,
each with its acknowledgement. Heads ahead of their number are stored and wait
as outside discard, and a packet promoted in discard is appended as a drop
entry, which the reader retires even if the port has left discard by then. The
port leaves discard only when the class queues and the push register of the
decision are empty and the reader is idle, besides the conditions of the
interface specification for the closing beat. A disabled port is in discard in
the same way.

Synthesis
~~~~~~~~~

The table gives ``make synth BLOCK=<unit>`` at 8x8 sizes, with the slack of
the worst setup path at the slow corner before placement and a clock of
2.5 ns. Cells include the RAM macros.

=================  =======  ==========  =============================================
Unit               Cells    WC setup    Note
=================  =======  ==========  =============================================
``egress_decide``  59,518   +719 ps     128 descriptors, before the flow epoch and
                                        the last change of the head selection, which
                                        is being reworked
``egress_reader``  36,406   +939 ps
``egress_desc``    2,797    ---
``egress_output``  9,149    ---
``egress_grant``   13,380   +1,186 ps   before its last two ports were added
=================  =======  ==========  =============================================

In the synthesis of the decision unit the promotion match and the descriptor
find-first stayed off its worst paths, so no stage was added for them.

The decision unit keeps a flow and number compare, a waiting flag and a
promotion request per descriptor, and with 128 descriptors it is past the
40,000 cells that one layout can take. Its layout is therefore made with
``DESCS`` 64 (``syn/config.mk``), which halves every per-descriptor
structure.

Acknowledgement mesh
--------------------

Each tile has one ``phk_ack_router`` with five ports. Messages are single
``space_msg_t`` flits routed in XY order on ``dest``, with valid and ready on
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
fenced flow has its flow part absorbed, and its space part is applied as for
any other flow.

At the egress every head decision reads the expected number of its flow, and a
read that finds the word lost in the named bank starts the fence. The head is
retired at its decision with its acknowledgement and reports ``EGRESS_DROP``
beside the start, and the waiting packets of the flow are flushed through the
promotion register as drop entries marked fenced, so the reader reports each
as ``FLOW_FENCED`` without the start bit. Later heads of the flow are retired
at their decision and report the fence the same way. The fence flag is read
in the decision cycle from the registered flow of the selected head.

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

Software resets a fenced flow once bit ``d`` of ``DRAINED`` at its source
reads 1, which is ``used_q[d] == 0`` (see Space state). The bit covers every
class from the source to ``d``, so the other classes to that destination must
be stopped while the flow drains. The tile statistics block returns the bits
on two extra indexes of its read bus (16 and 17), which the register block
maps to ``DRAINED``.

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
and a damaged word stays hidden until the flow writes it again. Both tiles
toggle the epoch of the flow in the same cycle. No RAM port is taken for the
reset.

A head that enters the stage in the cycle of the reset reads the entry flags
of that cycle, so the unit clears its registered flags for a head and an
acknowledgement of the reset flow. The head then starts the flow at sequence
number 0.

Words of the flow that were decided before the reset and are still held in
registers are dropped in the reset cycle. These are the two send writes and
the two acknowledged writes, each with its forwarding, and the entry of a head
of the flow that waits in the stage, which is cleared to the values after
reset. A waiting head is then decided as a fresh head of the reset flow would
be. A head sent in the reset cycle keeps its old number and epoch, and its
send write is dropped.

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

Reset guard
~~~~~~~~~~~

Each tile holds a reset guard (``phk_reset_guard``) with a settling flag per
destination. A ``FLOW_RESET`` that names the tile as source and a destination
below ``NODES`` sets the flag of that destination, also when the pair reads
drained in that cycle, because a head sent in the same cycle counts in
``used`` only from the next. The flag is cleared in a cycle in which bit
``d`` of the tile's ``DRAINED`` status reads 1. The guard answers on the tile
read bus with the timing of the counters, at index 18 and 19 with the flags
set and not drained (destinations 0 to 31 and 32 to 63) and at index 20 with
a bit that says whether any flag is set.

The register block keeps a pending bit per source, set by every taken reset
that names a source and a destination below ``NODES``. A ``FLOW_RESET`` write
whose source is pending first reads the guard word of that source that holds
its destination, and it is refused with ``pslverr`` when the bit of its
destination is set. A refused write leaves ``FLOW_RESET`` unchanged and sends
no command. A write whose source is not pending takes no wait states. Guard
reads and polls are held for 4 cycles after a taken reset, so that the flag of
that reset is set at its tile before it is read. While no register access
waits for a tile, a cursor steps over the sources one per cycle and reads
index 20 of the next pending one, and a source whose tile reports no flag
set is no longer pending.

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
