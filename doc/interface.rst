Pherkad-NoC interface specification
===================================

Pherkad-NoC is a mesh of identical tiles, one per line-card port. A frame
enters at the AXI4-Stream slave of its source port, crosses the mesh as a
wormhole packet of 256-bit flits and leaves at the AXI4-Stream master of its
destination port. Packets of one flow, that is one source, destination and
class, are delivered in the order their frames were accepted. Four traffic
classes share the mesh, class 0 with rate-limited priority and the others by
weight. An APB register block holds the configuration, the per-port counters,
the error log and the interrupt.

Builds
------

The 8x8 and 4x4 builds come from the same RTL and differ only in the
parameters ``MESH_X`` and ``MESH_Y`` of ``phk_fabric``.

======================  ==========  ==========
Parameter               4x4 build   8x8 build
======================  ==========  ==========
``MESH_X``, ``MESH_Y``  4, 4        8, 8
``NODES``               16          64
Longest path ``H_MAX``  6 hops      14 hops
``ID`` register         0x504B0404  0x504B0808
======================  ==========  ==========

Port ``n`` is the line-card port of node ``n``, which sits at
``x = n % MESH_X`` and ``y = n / MESH_X``. East is ``x + 1`` and north is
``y + 1``. The hop count of a packet is ``H = |x_d - x_s| + |y_d - y_s|``, and
every route is minimal, so a packet always crosses exactly ``H`` links between
routers. A packet to its own port has ``H = 0`` and still passes through the
local router.

Ports
-----

Per-port signals are packed arrays indexed by port number, so
``s_axis_tdata[n]`` is the data of port ``n``.

=================  =========  ==========================  =============================================
Signal             Direction  Width                       Meaning
=================  =========  ==========================  =============================================
``clk``            in         1                           single clock for the whole fabric
``rst_n``          in         1                           synchronous reset, active low
``s_axis_tvalid``  in         ``[NODES-1:0]``             ingress beat valid
``s_axis_tready``  out        ``[NODES-1:0]``             ingress beat accepted
``s_axis_tdata``   in         ``[NODES-1:0][255:0]``      ingress data
``s_axis_tkeep``   in         ``[NODES-1:0][31:0]``       ingress byte enables
``s_axis_tlast``   in         ``[NODES-1:0]``             last beat of an ingress frame
``s_axis_tuser``   in         ``[NODES-1:0][24:0]``       length, class and destination of the frame
``m_axis_tvalid``  out        ``[NODES-1:0]``             egress beat valid
``m_axis_tready``  in         ``[NODES-1:0]``             egress beat accepted
``m_axis_tdata``   out        ``[NODES-1:0][255:0]``      egress data
``m_axis_tkeep``   out        ``[NODES-1:0][31:0]``       egress byte enables
``m_axis_tlast``   out        ``[NODES-1:0]``             last beat of an egress frame
``m_axis_tuser``   out        ``[NODES-1:0][11:0]``       error flag, class and source of the frame
``psel``           in         1                           APB select
``penable``        in         1                           APB enable
``pwrite``         in         1                           APB write
``paddr``          in         16                          APB byte address
``pwdata``         in         32                          APB write data
``pstrb``          in         4                           APB write strobes
``prdata``         out        32                          APB read data
``pready``         out        1                           APB ready
``pslverr``        out        1                           APB error response
``irq``            out        1                           interrupt, active high
=================  =========  ==========================  =============================================

Frames
------

Ingress side information
~~~~~~~~~~~~~~~~~~~~~~~~

``s_axis_tuser`` is sampled on the first beat of a frame and ignored on the
other beats. The destination and class fields are wider than their legal
ranges so that out-of-range values can be sent and are checked.

===========  =======  ========================================================
Bits         Field    Meaning
===========  =======  ========================================================
``[24:11]``  length   frame length in bytes, legal range 1 to 9216
``[10:8]``   class    traffic class, legal range 0 to 3
``[7:0]``    dest     destination port, legal range 0 to ``NODES - 1``
===========  =======  ========================================================

Egress side information
~~~~~~~~~~~~~~~~~~~~~~~

===========  =======  ========================================================
Bits         Field    Meaning
===========  =======  ========================================================
``[11]``     error    frame is error-marked, valid on the beat with TLAST and
                      zero on every other beat
``[10:8]``   class    class of the frame, upper bit zero, valid on every beat
``[7:0]``    source   source port, upper bits zero, valid on every beat
===========  =======  ========================================================

Beats and bytes
~~~~~~~~~~~~~~~

A frame of ``L`` bytes has ``B = ceil(L / 32)`` beats, from 1 to 288, and
byte ``i`` of the frame is carried in beat ``i / 32`` on
``tdata[8*(i%32)+7 : 8*(i%32)]``. TKEEP is all ones on every beat except the
last. On the last beat it is contiguous from bit 0 and has
``L - 32*(B-1)`` bits set. TLAST is set on the last beat only. A frame of
``B`` beats becomes exactly ``B`` flits inside the fabric, and a delivered
good frame is identical in beats, TDATA, TKEEP and TLAST to the frame that
was sent, and carries the class and source port of that frame.

A frame delivered with the error flag keeps its source, class and place in
its flow, and has at most its declared number of beats. Its TDATA and TKEEP
are not specified, except for a closing beat (see `Stall and discard`_).

Stream rules
~~~~~~~~~~~~

Both sides follow the AXI4-Stream handshake. A beat is transferred at a rising
edge of ``clk`` where TVALID and TREADY are both high. TSTRB, TID, TDEST and
TWAKEUP are not present.

At the ingress, the line card must hold TVALID, TDATA, TKEEP, TLAST and TUSER
stable from the cycle TVALID rises until the beat is transferred. The fabric
samples only transferred beats and does not check stability. TREADY does not
depend combinationally on TVALID or on the mesh, and it can be low for any
number of cycles. It is low during reset, while the admission unit holds a
waiting packet from this port, and while the ingress buffer is full. Frames
may follow each other without idle cycles. Dropped frames are accepted in the
same way as good frames and then discarded.

At the egress, the fabric holds TVALID, TDATA, TKEEP, TLAST and TUSER stable
from the cycle TVALID rises until the beat is transferred, including while the
port is in discard. TVALID does not wait for TREADY. Packets are forwarded
cut-through, so a frame can have idle cycles between its beats when its flits
are still arriving. The sink may hold TREADY low at any time, subject to the
stall rules in `Stall and discard`_.

Flits and links
---------------

These formats are internal. They are given because unit testbenches and
assertions observe them and because error injection targets their fields.

A flit carries two SECDED-coded copies of its control word, two coded copies of
the header, the birth epoch and age level of its packet and the coded payload,
407 bits in all. Every
coded word is ``{check bits, data bits}``, with ``k + secded_check_w(k)`` bits
for ``k`` data bits (extended Hamming, single-error correcting and
double-error detecting). Fields are listed from the most significant bit
down.

===========  ====  ==========================================================
Field        Bits  Content
===========  ====  ==========================================================
``ctrl_a``   8     control word (4 data bits), first copy
``ctrl_b``   8     control word, second copy
``hdr_a``    48    header (41 data bits), first copy
``hdr_b``    48    header, second copy
``birth``    12    birth epoch, bits [15:4] of the ingress time of the frame's
                   first beat plus ``AGE_HOP`` per hop taken, or a stand-in
                   once the packet has reached level 2047, not protected
``level``    11    age level of the packet in the cycle the flit is on the
                   link, not protected
``payload``  272   byte count (6 bits) and data (256 bits)
===========  ====  ==========================================================

=============  ====  ============================================================
Control field  Bits  Meaning
=============  ====  ============================================================
``ftype``      2     bit 0 head, bit 1 tail (body 00, head 01, tail 10,
                     head and tail 11)
``poison``     1     a double-bit payload error was found in this packet
``error``      1     the packet was closed with an error tail at the ingress
=============  ====  ============================================================

The header is meaningful on head flits and zero on the others. ``birth`` and
``level`` are meaningful on head flits. They only steer arbitration, so an
error in them can delay a packet but never misroute or lose it. Router buffers
keep of ``level`` only whether it is 2047 and whether it is 1024 or more. The
sender (an output unit, or the admission unit
on the local link) computes it when it loads the link register, so that a head
arriving into an empty VC can request with its age without any arithmetic on
the link.

============  ====  ===========================================================
Header field  Bits  Meaning
============  ====  ===========================================================
``dest``      6     destination node
``src``       6     source node
``cls``       2     class
``seq``       12    sequence number within the flow
``len``       9     declared length in flits, 1 to 288
``mode``      2     admission mode: open 0, ordered 1, reserved 2
``route``     4     remaining direction at the router that reads it, ``dx``
                    then ``dy``, each none 0, plus 1 or minus 2
============  ====  ===========================================================

A link carries one flit per cycle with a 3-bit VC number, and returns one
credit per cycle with its VC number in the other direction. VC ``2c`` is the
adaptive VC of class ``c`` and VC ``2c+1`` its escape VC. Each VC buffer holds
16 flits, and after reset the sender holds 16 credits per VC. The sender
spends one credit per flit and the receiver returns one credit for every flit
that leaves the VC buffer, so for every VC of every link the credits held by
the sender plus the flits in transit, in the receiver's buffer and in
returning credits always add up to 16. The flits of one packet travel on one
VC, and packets on one VC never interleave. A new head may enter an adaptive
VC only after the previous tail has left the sender and every credit of that
VC is back. An escape VC takes a new head as soon as the previous tail has
been sent. The same rules hold on the link from the local router into the
egress. On the link from the admission unit into the local router, a new head
may enter either VC of its class as soon as the previous tail has been sent
and the VC has a credit. Seen on a link, the flits sent on a VC minus the
credits returned for it stay between 0 and 16, and are 0 whenever the fabric
is idle.

Routing
-------

Every packet takes a minimal path. At every router, the head of an open or
reserved packet may leave on the adaptive VC of its class on any productive
port (one that reduces the distance) or on the escape VC of its class on the
dimension-order port (X first, then Y, then the local port). Such a head may
return from an escape VC to an adaptive VC at the next router. Between
two productive ports the router prefers the one with more free credits summed
over its VCs. The escape VCs alone form an XY network without cycles, which is
what keeps the mesh free of deadlock.

An ordered packet uses only the escape VC of its class on the dimension-order
port at every router, from the source router to the egress, so the ordered
packets of one flow follow one path of escape VCs and cannot overtake each
other.

When ``CTRL.xy_only`` is set, the productive set of every head is reduced to
the dimension-order port, and both VCs of the class remain usable there. Every
packet then follows the XY path.

Classes and arbitration
-----------------------

Every router output port chooses among the flits that request it in four
tiers. Body and tail flits belong to the class of their packet.

1. Class 0 within its profile. A token bucket per output port gains
   ``C0_RATE / 256`` flit per cycle up to ``C0_BURST`` flits and starts full
   after reset. A class 0 flit is in profile while the bucket holds at least
   one flit, and each flit granted in this tier takes one flit from the
   bucket. Class 0 beyond its profile competes in the second tier without
   cost to the bucket.
2. Weighted round robin over flits among the requesting classes, with class
   ``c`` receiving ``CLASS_WEIGHT`` field ``c`` flits per round. The tier is
   work conserving. A class of weight 0 is served only when no class of
   nonzero weight requests, and classes of weight 0 share by round robin.
3. Within the chosen class, the oldest head. With ``d = (now[15:4] - birth)
   mod 4096``, the age level is ``min(2047, d)``, or 0 when ``d`` is 3968 or
   more, where ``now`` is the tile's 16-bit cycle counter. The ingress sets
   ``birth`` to bits [15:4] of ``now`` when the frame's first beat was
   presented, later by the source lead of `Source fair share`_, and every
   router adds ``AGE_HOP`` (2) to it as the flit leaves on a link, so a
   packet is charged 32 cycles of age for every hop. All tiles leave reset
   together, so their counters agree. A birth can lead the clock by up to
   ``WINDOW + 2*D`` epochs, where ``D`` is the mesh diameter in hops (92
   epochs in the 8x8 build with the largest ``WINDOW``), and the 128 values
   of ``d`` that read 0 keep such a birth from reading as an old one. The
   level of a head on a link is the level for the cycle it is on the link.
   A head that waits at the front of a router input VC keeps level 2047 from
   the cycle it reaches it until it leaves, even when ``d`` moves into the
   range that reads 0. A flit that leaves such a front is sent with a
   stand-in birth of
   ``now[15:4] - 2047`` for the cycle it is on the link, in place of the
   charged birth, so it arrives at level 2047. Body and tail flits rank by
   their own birth, except that every flit behind a flit of its packet that
   left a front at level 2047 reads 2047 at that front and is sent on with
   the stand-in as well. While a flit waits behind the front of its VC, its
   level goes on from the level it had on the link and stops at 2047, so a
   flit that arrives at 2047 reads 2047 at its front however long it waited,
   and a packet that reached 2047 at a VC front keeps that level at every
   later router. In an escape VC a flit can wait behind any earlier packets,
   up to 16 one-flit ordered packets, as well as behind the body of one. The
   exception is a flit that arrives below 2047 and whose age from birth has
   reached the limit in the table by the first cycle in which it is two places
   behind its front, which is the cycle after the grant of the flit three
   places ahead of it. A flit that comes to two places behind one cycle before
   its limit reads 2047 at its front, and one that comes there in the cycle of
   its limit misreads. A flit that misreads moves up with the level that its
   birth gives by the rule above, except that a flit that arrived at 1024 or
   more reads 2047 while ``d`` is below 1024 or 3,968 or more.

   ===================  ====================================================
   Level on arrival     Age at two places behind from which a flit misreads
   ===================  ====================================================
   2047                 never
   1024 to 2046         5,120 epochs (81,920 cycles)
   0 to 1023            3,968 epochs (63,488 cycles)
   ===================  ====================================================
4. Round robin among equal levels.

When every class requests an output port, class ``c > 0`` therefore receives
at least ``(1 - C0_RATE/256) * w_c / (w_0 + w_1 + w_2 + w_3)`` of the
port's flit slots, where ``w_k`` are the class weights. With the reset values this is
0.1875 flit per cycle for each of classes 1 to 3, and class 0 receives the
rest.

The tiers choose among the input VCs that request one output port. An input
port granted by more than one output port in an allocation iteration takes
one of its granted VCs by round robin over its eight VCs, whatever their
class or level, so a head at level 2047 can wait behind younger flits of the
same input port.

The egress port applies the same tiers to whole packets when it admits the
heads waiting in its landing buffers into the store, because at a loaded port
the store decides the order in which flits leave. There the bucket gains
``C0_RATE / 256`` flit for every flit sent on the port, and the weighted round
robin counts declared lengths. A class 0 packet is in profile when the bucket
holds its declared length or is full. While at least 16 pages of the
in-order region are in use and a class 0 packet is arriving at the port, class
0 also takes the first tier with the bucket above zero and the port waits for
that packet. A class 0 packet is charged to the bucket
whenever the bucket holds it, whichever tier chose it, so the bucket can go
below zero by less than one packet. Within a class the head that landed first
is taken.

The shares below hold over a window in which the master port transfers ``T``
flits and every class has frames to the port waiting at its sources. ``W`` is
the sum of the weights, ``L`` is the longest packet in flits, and ``R_c`` is the sum of the declared lengths
of the reserved packets of class ``c`` whose heads reached the port before the
end of the window and whose sequenced acknowledgement had not been sent by
then. A reserved head is charged when it is written to its slot, which can be
long before it is sent. A head decided while the port is in discard is not
charged, including a reserved head written to its slot then. Each other source holds at most one reservation at the
port, so ``R_c`` is at most ``(NODES - 1) * 4 * res_pages(NODES)`` flits (720
in the 4x4 build and 504 in the 8x8 build).

=============  ==================================================================
Class          Flits in the window
=============  ==================================================================
``c > 0``      at least ``(1 - C0_RATE/256) * w_c / W * T - W - 2 * L -
               w_c / W * (C0_BURST + L) - R_c``
0, first tier  at most ``C0_RATE/256 * T + C0_BURST + L``
0, total       at most the first tier and ``w_0 / W`` of the rest, and at least
               ``(C0_RATE/256 + (1 - C0_RATE/256) * w_0 / W) * T - W - 2 * L -
               R_0`` when ``C0_BURST`` is at least
               ``L + C0_RATE/256 * (L + 4)`` and no reserved packet is sent
=============  ==================================================================

The term ``w_c / W * (C0_BURST + L)`` is the part of the weighted tier that
class 0 can take with a full bucket at the start of the window and one packet
of debt at its end.

The bucket stops gaining while it is full, and it can fill while a head of
another class waits for store space. Such a wait sends at most ``L + 3`` flits
of in-order packets, so a bucket that starts the wait below one class 0 packet
does not fill when ``C0_BURST`` meets the condition in the table. Reserved
packets sent during the wait add to the gain, and a head chosen in the cycle
after a class 0 charge starts its wait with the bucket of that cycle, so the
class 0 floor is not guaranteed while reserved packets are sent at the port
and is not proven for the second case.

Source fair share
~~~~~~~~~~~~~~~~~

Oldest-first ranking shares waiting time between sources, not throughput. At
saturation the sources at the edge of the mesh, whose first link carries only
their own packets, would take the most. Every tile therefore keeps a lead
``L`` for its own source in its admission unit, counted in 1/16 cycle. A
source that has sent more than one flit per ``FAIR.PERIOD / 16`` cycles
recently has a positive lead, and its next adaptive head is stamped with a
birth later than its presentation, so it loses contests downstream and its
injection slows. A source at or below that rate keeps a lead of 0 and its
heads are stamped as described above.

Let ``WINDOW`` be ``FAIR.WINDOW``, read as 64 when it is larger, and
``PERIOD`` be ``FAIR.PERIOD``. The rule is on when both are nonzero. The lead
follows these rules:

1. It is 0 after reset and while the rule is off. In every cycle it is at
   most ``256 * WINDOW`` for the ``WINDOW`` of the cycle before, so a head
   sent in the cycle in which a smaller window arrives can still take a lead
   above that window.
2. In every cycle in which the admission unit sends no head it falls by 16,
   down to 0.
3. In the cycle in which the unit sends the head of a packet of ``n`` flits
   (its declared length), the head takes the lead ``s`` of that cycle, and the
   lead becomes ``min(256 * WINDOW, s + n * PERIOD)``. Every packet sent
   counts, whatever its mode, class and VC. A packet dropped at admission does
   not.

A packet sent on an adaptive VC takes the birth epoch bits [15:4] of
``t_p + floor(s / 16)``, where ``t_p`` is the cycle in which the first beat of
its frame was presented, so a wait at admission still counts. With ``s`` = 0
this is the birth of the rule off. A packet sent on an escape VC (ordered
mode) takes its birth from ``t_p`` whatever the lead. Body and tail flits
carry the birth of their head. A source that sends ``n`` flits no more often
than every ``n * PERIOD / 16`` cycles is therefore always stamped with
``t_p``, and a source that saturates alone is stamped at most ``16 * WINDOW``
cycles after ``t_p``, however long it saturates.

When the rule is on, a router that sends a flit on an escape VC of a network
port, not the local port, limits its charged birth ``birth + AGE_HOP`` to the
bound ``e + AGE_HOP * h``, where ``e`` is bits [15:4] of ``now`` in the cycle
the flit is on the link and ``h`` is the Manhattan distance from the packet's
source to the receiving router. The bound replaces the charged birth when the
charged birth is 1 to 64 epochs after it modulo 4096, and the flit then reads
level 0 on the link. Stand-in births are not changed. Without a lead a
charged birth is at most the presentation epoch plus ``AGE_HOP`` per hop, so
the bound never applies, and a flit without a lead that has waited into the
band of ``d`` that reads 0 lies more than 64 epochs after the bound and keeps
its birth. With a lead the bound cuts the stamp back, so a packet in an
escape VC never ranks younger than one presented at its source in its send
cycle, and packets of other sources queued behind it in that VC do not pay
for the part of the lead that is still ahead of the clock. The bound removes
only that part. A packet that has waited in the mesh longer than its lead
carries the whole lead into an escape VC, because the charged birth is then
no later than the bound.

With the rule off every link carries exactly the flits it carries without the
rule, once the packets stamped while it was on have been delivered. A write
to ``FAIR`` applies from the cycle it reaches the tile. The charge of a head
uses the ``PERIOD`` in force when the head entered the admission stage.
Turning the rule off clears the lead at once, and packets already stamped
with a lead keep their births and are no longer bounded in escape VCs. Births
stamped under a larger window keep their lead when the window shrinks.

End-to-end ordering
-------------------

Flows and admission modes
~~~~~~~~~~~~~~~~~~~~~~~~~

Frames dropped at the ingress take no sequence number. Every other packet
takes the next 12-bit sequence number of its flow at the source, counting from
0 after reset and wrapping at 4096. The source's admission unit then sends it
in one of three modes, applying these rules in order:

1. Open, if no earlier packet of the flow is outstanding, the flow is idle
   and the packet has not waited.
2. Ordered, if no open or reserved packet of the flow is outstanding and
   fewer than 255 ordered packets of the flow are outstanding.
3. Reserved, if this source's reservation at the destination is free, the
   destination is not the source's own port, and the packet has at most
   ``4 * res_pages(NODES)`` flits (48 flits in the 4x4 build, 8 flits in the
   8x8 build). A port holds no reservation for its own traffic.
4. Otherwise the packet waits and the ingress holds TREADY low. When the wait
   ends the packet is sent ordered or reserved, by rules 2 and 3.

A packet is outstanding from the cycle its head is sent into the router until
the source receives its sequenced acknowledgement. A head is sent in the cycle
in which the admission unit decides it, which is the cycle before its first
flit is on the local link. A source holds at most one reservation per
destination, shared by its four classes. Open and reserved packets enter the
mesh on the adaptive VC of their class and ordered packets on the escape VC.

Time at the source is divided into idle periods of 8 cycles per node, which
is 128 cycles in the 4x4 build and 512 cycles in the 8x8 build. A period
starts in every cycle in which bits [6:0] of ``now`` (4x4 build) or bits
[8:0] (8x8 build) are 0. A flow is idle in a cycle when either of these
holds:

* None of its heads was sent in that cycle's period before it or in the
  period before that. A flow that sent a head less than one period earlier
  is therefore not idle by this condition, and one that sent none for two
  periods is.
* The escape VC of its class on the local link, from the admission unit to
  the router of the same node, is stalled.

Flits are outstanding on the escape VC of class ``c`` of the local link in a
cycle when the flits of that VC on the link in that cycle or earlier
outnumber the credits of that VC returned before it. A cycle counts toward a
stall of the VC when flits are outstanding on it and no credit of the VC is
returned in the cycle. The VC is stalled in a cycle when each of the 64
cycles before it counts. Each class is counted on its own, so a stall of one
class makes no flow of another class idle. A packet of a stalled class that
has nothing of its flow outstanding and has not waited is therefore sent open
on the adaptive VC, and does not queue behind the flits that hold the escape
VC.

``rst_n`` makes every flow idle, and a flow reset does not change which heads
count as sent. The record of heads sent is held in flops. It is not one of the
state tables (see `State tables`_) and has no code, and an error in it can
change only whether a packet with nothing outstanding is sent open or
ordered. The record keeps no time stamp and periods follow the bits of
``now``, whose wrap every 65,536 cycles falls on a period boundary in both
builds, so the wrap does not change which flows are idle.

Open and ordered packets are in-order packets. They always reach the
destination in sequence, because an open packet has no outstanding
predecessor and the ordered packets of a flow share one path of FIFO
channels. Only a reserved packet can arrive ahead of its predecessor, and it
lands in space set aside for it. A packet that fails rule 1 only because its
flow is not idle has nothing outstanding, so it meets rule 2 and is sent
ordered. The idle condition keeps a flow that sends often in ordered mode
between packets, and it does not change the ordering argument, because a
packet is sent open only when nothing of its flow is outstanding.

Acknowledgements
~~~~~~~~~~~~~~~~

The destination's egress returns acknowledgements to the source on a separate
acknowledgement mesh, whose sinks at the admission units always accept. A
sequenced acknowledgement is sent when a packet is appended to the egress
ready queue in order, or when it is retired without delivery. A release
returns the reservation when a reserved packet has been delivered or retired.
When both fall together they travel as one message. Every message names the
acknowledging node, the class and the mode of the packet.

For the release, and wherever a descriptor or slot is held until delivery, a
packet counts as delivered when its last flit is read from the reorder store,
or, for a one-flit packet sent past the store, when the reader takes it. Its
descriptor or slot is freed in that cycle and its release is queued, before
the frame is taken at the master port. The output stage behind the store holds at most 5
beats (4 in the beat queue, counting the beat returning from the store read,
and 1 in the output register), so at most 5 packets of a port have been
counted as delivered and not yet taken at the port.

An acknowledgement that the source does not expect comes from a fault of the
destination or of the acknowledgement mesh, or from a flow reset without the
fence (see `Flow reset`_). A sequenced part is
unexpected when no packet of the named flow is outstanding in the named mode,
or the mode is not one of the three. A release is unexpected when the source
holds no reservation at the acknowledging node. The admission unit leaves its
tables unchanged for the unexpected part, applies any expected part, and
reports ``PROTOCOL``. Other flows and destinations are not affected. The
outcome of an unexpected sequenced part is not specified when the head of a
packet of the same flow and mode is sent to the router in the cycle in which
the acknowledgement reaches the admission unit or in the next cycle, because
the two meet in the tables. A release that reaches the admission unit in the
cycle in which the head of a reserved packet to the same destination is sent
to the router, or in the cycle before, is always unexpected, because that
reservation was free when the head was decided and its own release can only
follow the packet's delivery. It is reported as ``PROTOCOL`` and the new
reservation stays held.

Reorder store
~~~~~~~~~~~~~

Each egress holds a reorder store of 1024 flits (32 KiB) in pages of 4 flits,
which writes one flit and reads one flit every cycle whatever the packet
boundaries.

.. list-table::
   :header-rows: 1

   * - Part of the store
     - 4x4 build
     - 8x8 build
   * - Reserved slot per other source, ``res_pages(NODES)``
     - 12 pages
     - 2 pages
   * - Reserved slots in all
     - 180 pages
     - 126 pages
   * - In-order region, ``inorder_pages(NODES)``
     - 76 pages
     - 130 pages
   * - In-order descriptors
     - 64
     - 64

Every head passes one decision stage, one head per cycle. A reserved head is
always taken into its source's slot. An in-order head is taken only when the
in-order region has room for its whole declared length and a descriptor is
free. Among the waiting in-order heads the class tiers of the egress (see
Classes and arbitration) choose a class, and within the class the head that
reached the front of its landing VC first is chosen (the lower VC first when
two did so in the same cycle). The chosen head is held until it is taken, and
while it does not fit no other in-order head is taken. When a reserved head and an in-order head are both ready, the decision
stage alternates between the two kinds.
An in-order head always carries the expected number of its flow, so it is
appended to the ready queue when taken. After every append, every retirement
and every slot write, the source's slot is checked and its packet is appended
if it holds the expected number. A reserved packet is dropped instead of
delivered when its error tail has arrived before its output started, or when
its number becomes expected while the port is in discard. It keeps its number
and its pages in its slot until its number becomes expected, and is then
appended like any other packet, which sends its sequenced acknowledgement. It
is dropped when it reaches the head of the ready queue, which frees its pages
and sends its release. The expected number therefore never skips such a
packet and a drop never leaves a gap. Packets leave the ready queue in the
order they were appended.

No state of the store blocks the packet it waits for
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take an egress and a flow whose expected packet ``E`` has not yet been
appended. The argument has six steps.

1. Every packet taken by the egress owns its space. A reserved packet owns its
   slot, because its source holds the reservation until the packet is
   delivered or retired. An in-order packet is taken only with space for its
   declared length and a descriptor. The store writes one flit per cycle,
   which is the rate of the link into the egress, so the flits of a packet
   that has been taken always leave the landing buffer.
2. Every packet in the in-order region is in the ready queue, because an
   in-order packet is appended when it is taken. Reserved packets that are not
   yet expected occupy only their own slots.
3. The ready queue drains. Its packets leave in order at the sink's rate, and
   the output of a packet waits only for the packet's own later flits. Those
   flits travel in VCs that the packet holds alone, the escape network drains
   by induction in XY order, and at the egress they are written as they land
   (step 1), so they always arrive.
4. The in-order region therefore empties once the sink has accepted at most
   the 1024 flits held by the store. The region holds at least 72 pages, room
   for one packet of the maximum 288 flits, and every descriptor belongs to a
   packet in the ready queue, so the chosen in-order head fits once the
   region has emptied. Because other heads are held back while it does not
   fit, freed pages are kept for it. A waiting head of a class of nonzero
   weight is chosen within one round of the weighted round robin once its
   class has regained a positive quota, which takes at most
   ``(debt + w_c) / w_c`` rounds after a long packet left the class in debt.
   In a round every other class is chosen only until its quota of at most its
   weight is spent, plus the class 0 heads the bucket allows, and at most one head of
   its own class (in the other landing VC) is ahead of it. Every in-order head
   of a class of nonzero weight that reaches the front of its landing VC is
   therefore taken after a bounded number of region drains. A head of a class
   of weight 0 is chosen only when no class of nonzero weight requests, so its
   wait is bounded only by the traffic of the other classes.
5. A reserved head is taken within two decisions of reaching the decision
   stage, because the stage alternates between reserved and in-order heads,
   and the slot check after every append, retirement and slot write appends it
   as soon as it is expected. A reserved packet to be dropped is appended at
   that point and dropped at the head of the ready queue, so a drop never
   leaves a gap.
6. If the sink stops draining, the stall rules put the port in discard after
   ``STALL_LIMIT`` cycles. In discard every head that carries the expected
   number of its flow is retired from the landing buffers at line rate without
   store space, and a reserved head that is not yet expected is written to its
   own slot at the same rate (step 1).

The landing buffers therefore always drain (steps 1, 4, 5 and 6), so ``E``
reaches the egress even while the store is full and ``E`` travels on the
escape network. If ``E`` is an in-order packet it is taken and appended by
steps 2 and 4. If ``E`` is reserved it is in its slot and is appended or
retired by step 5. A full store holds only packets in the ready queue and
packets in their own slots, and neither waits for ``E``.

Sequence number range
~~~~~~~~~~~~~~~~~~~~~

The egress compares 12-bit numbers modulo 4096, which is safe while the
packets of one flow that are anywhere in the fabric span fewer than 4096
numbers. They do, by a wide margin.

* The outstanding packets of a flow are either at most one open and one
  reserved packet, or at most 255 ordered packets and one reserved packet.
  Rule 1 needs no packet outstanding, a reservation admits one packet, and
  rule 2 needs no open or reserved packet outstanding and caps the ordered
  count. Rule 3 does not look at ordered packets, so a packet that fails rule
  2 only on the cap is sent reserved when the reservation is free.
* Ordered packets that have not reached the egress decision stage sit in the
  escape VCs of one XY path. That path has ``H + 1`` router input VCs and one
  egress landing VC of 16 flits each, and every packet has at least one
  flit, so at most ``16 * (H + 2)`` such packets exist, which is 256 in the
  8x8 build and 128 in the 4x4 build.
* Packets past the decision stage and not yet delivered hold one of the 64
  in-order descriptors or the source's single slot, at most 65 packets.
  Delivery here is the read of the last flit from the store (see
  Acknowledgements), and the output stage holds at most 5 more packets, so at
  most 70 packets of a flow are past the decision stage and not yet taken at
  the master port.

The reserved packet of a flow is either in the mesh on adaptive VCs or in the
source's slot, so it is counted once. A flow therefore has at most 255 ordered
packets before the decision stage in the 8x8 build (the cap, below the 256
places) or 128 in the 4x4 build, one reserved packet, 64 packets with
in-order descriptors and 5 in the output stage. That is at most 325 packets of
one flow in the fabric at any time in the 8x8 build and 198 in the 4x4 build.

Progress bound
~~~~~~~~~~~~~~

Every packet whose destination drains is delivered or retired within the bound
below. The bound is generous so that a testbench can use it as a watchdog.

The fabric is said to drain at interval ``R`` when every sink, whenever its
TVALID is high, raises TREADY at least once in every ``R`` cycles, and every
source presents each next beat of a frame within ``R`` cycles after the
previous beat was transferred, not counting the idle cycles that end a frame
with a ``GAP`` error. Take a packet ``P`` of class ``c`` with ``n``
flits and ``H`` hops. Its first beat is presented at the ingress at cycle
``t_p`` and transferred at cycle ``t_in``. A packet is said to be ahead of
``P`` when it goes to the same destination, of any class and source, is
neither delivered nor retired at ``t_in``, and meets one of these
conditions:

1. Its first beat was presented before ``t_p + 16 + 32*D + 16*F``, where
   ``D`` is the mesh diameter in hops (14 in the 8x8 build, 6 in the 4x4
   build) and ``F`` is ``WINDOW`` with the source fair share rule on and 0
   with it off (see `Source fair share`_).
2. It is neither delivered nor retired at some cycle ``t`` at least 32,737
   cycles after its first beat was presented, in which ``P`` is neither
   delivered nor retired. Only such a packet can hold the top age level
   (2047).
3. ``P`` is neither delivered nor retired at ``t_p + 63472``, and the
   packet's first beat was presented before ``P`` is delivered or retired.

Condition 1 covers every packet that can rank above or level with ``P`` while
both levels are below the top. A packet presented ``16 + 32*D`` cycles after
``P`` is at least one epoch younger than ``P`` even when ``P`` has taken
``D`` more hops, because each hop charges 32 cycles, and the term ``16*F``
allows for the lead of ``P``. Condition 2 covers the
ties at the top level, which a head keeps at every later router. Condition 3
covers a ``P`` that reads level 0 or a wrapped level after a long wait away
from every VC front (see `Classes and arbitration`_), for example at
admission or behind earlier packets in an escape VC. A lead only delays
that point, so condition 3 keeps the figure of a packet without one. Heads that tie
because they were presented in the same epoch are inside the window of
condition 1, so the bound has no separate term for them.

Let

* ``Y`` be the number of flits in the packets ahead of ``P``, ``P`` excluded
* ``K`` be ``W / w_0`` for class 0 and
  ``(W / w_c) * 256 / (256 - C0_RATE)`` for the other classes, where
  ``W = w_0 + w_1 + w_2 + w_3`` and ``w_c`` is at least 1
* ``S`` be the number of stall events at other ports between ``t_in`` and
  the delivery of ``P``

Then the last beat of ``P`` is transferred, or ``P`` is retired, no later than
cycle::

  t_in + 8*H + 256 + C0_BURST
       + K * R * (n + Y + 1024 + 288*(H + 2))
       + S * STALL_LIMIT

``Y`` and ``S`` can grow while ``P`` waits, so a watchdog compares the cycle
with the bound evaluated on the counts so far. The bound holds for every
packet when ``R * 1088 <= STALL_LIMIT``, so that a draining port is never put
into discard. With the reset values this allows ``R`` up to 3, and ``K`` is 4
for class 0 and about 5.33 for the other classes.

Performance
-----------

=========================================  ================================================
Figure                                     Value
=========================================  ================================================
Zero-load latency, ``H`` hops              at most ``3*H + 8`` cycles (design ``3*H + 7``)
Saturation throughput, 8x8 build           at least 0.40 flit per cycle per node
Fairness at offered load 1.0, 8x8 build    every source within 15% of the mean
=========================================  ================================================

Latency is counted from the rising edge at which the first beat of a frame is
transferred at the ingress to the rising edge at which its first beat is
transferred at the egress, with the sink holding TREADY high and no other
traffic.

Throughput is measured in the 8x8 build with reset configuration values, all
traffic in class 1, destinations uniform over the nodes other than the source,
and lengths uniform from 1 to 39 flits (full beats, mean 20). Each source has
an unbounded queue and generates frames at the offered load in flits per cycle.
Sinks hold TREADY high. Accepted throughput is the number of flits delivered
per cycle per node over a measurement window that follows a warm-up, and the
saturation figure is the accepted throughput at offered load 1.0. The same
runs with the four classes mixed uniformly are reported beside it. Fairness
compares the delivered flits of each source over the window at offered load
1.0, and the run with ``CTRL.xy_only`` set is reported beside it.

Errors
------

Every error raises an event of one error kind (see `Error kinds`_) at the
node where it is found, and the counters in the table below count it there.
Only the first error found in a frame is reported. When several checks fail
on the same beat, each of their kinds is reported in that cycle (see
`Error log`_).

Ingress checks
~~~~~~~~~~~~~~

The head checks apply to the first beat, with ``PORT_ENABLE`` as sampled
then. The body checks compare every beat ``k`` of a frame, counted from 1,
with the declared beat count ``B``. A short frame has TLAST on a beat
``k < B``. A long frame lacks TLAST on beat ``B``. A TKEEP hole is a beat ``k < B`` whose
TKEEP is not all ones, or a beat ``B`` whose TKEEP differs from the mask given
in `Beats and bytes`_. A gap error occurs when TVALID has been low for
``GAP_LIMIT + 1`` consecutive cycles after a beat of the frame and before its
last beat.

After a body error the packet is either dropped whole, if its head has not
left the ingress, or closed with an error tail as its flit ``k``, where ``k``
(counted from 1) is the beat on which a body error was found, or as its flit
``k + 1`` after a gap that follows ``k`` beats. The tail never lies beyond the
declared length. Which one happens depends on internal
timing and is free. In both cases the rest of the frame, up to the beat with
TLAST, is accepted and discarded. A frame with a body error on its first beat
is always dropped whole.

Error outcomes
~~~~~~~~~~~~~~

In the table, counters of the source port are counted at the ingress node and
those of the destination port at the egress node.

.. list-table::
   :header-rows: 1
   :widths: 24 30 26 20

   * - Case
     - Outcome
     - Counter
     - Error kind
   * - destination not below ``NODES``
     - frame dropped, no sequence number
     - ``RX_DROPS``
     - ``DEST_RANGE``
   * - destination port disabled
     - frame dropped, no sequence number
     - ``RX_DROPS``
     - ``DEST_DISABLED``
   * - class above 3
     - frame dropped, no sequence number
     - ``RX_DROPS``
     - ``CLASS_RANGE``
   * - length 0 or above 9216
     - frame dropped, no sequence number
     - ``RX_DROPS``
     - ``LEN_RANGE``
   * - own port disabled
     - frame accepted and dropped
     - ``RX_DROPS``
     - ``PORT_DISABLED``
   * - short frame
     - dropped, or closed with an error tail (free)
     - ``RX_DROPS`` or ``RX_ERROR_TAILS``
     - ``SHORT_FRAME``
   * - long frame
     - as a short frame
     - as a short frame
     - ``LONG_FRAME``
   * - TKEEP hole
     - as a short frame
     - as a short frame
     - ``KEEP_HOLE``
   * - idle gap
     - as a short frame
     - as a short frame
     - ``GAP``
   * - error-tailed packet at the egress
     - dropped and retired if its output has not started at the egress, otherwise delivered error-marked (free)
     - ``TX_DISCARDS``, or ``TX_PACKETS`` and ``TX_ERROR_PACKETS``
     - ``EGRESS_DROP`` or ``ERROR_DELIVERY``
   * - single-bit error in a payload, a control or header copy, or the store
     - corrected, no other effect
     - ``ECC_CORRECTED``
     - ``ECC_SINGLE``
   * - double-bit error in a payload, in a router buffer, a landing buffer or the store
     - packet delivered error-marked
     - ``ECC_UNCORRECTED`` where found, then ``TX_PACKETS`` and ``TX_ERROR_PACKETS``
     - ``ECC_DOUBLE`` where found, then ``ERROR_DELIVERY``
   * - double-bit error in one control or header copy
     - other copy used, no other effect
     - ``HDR_REPAIRS``
     - ``HDR_COPY``
   * - single-bit error in a state table word
     - corrected, no other effect
     - ``ECC_CORRECTED``
     - ``ECC_SINGLE``
   * - double-bit error in one copy of a state table word
     - other copy used, no other effect
     - ``ECC_UNCORRECTED``
     - ``ECC_DOUBLE``
   * - admission word (table 0 or 1) lost in both copies
     - flow fenced at the source, see `Words lost in both copies`_
     - ``ECC_UNCORRECTED``, then ``RX_DROPS`` per frame dropped
     - ``FLOW_FENCED``
   * - expected number (table 4) lost in both copies in a reserved decision
     - flow fenced at the destination, see `Words lost in both copies`_
     - ``ECC_UNCORRECTED``, then ``TX_DISCARDS`` per packet retired
     - ``FLOW_FENCED`` and ``EGRESS_DROP``, then ``FLOW_FENCED`` per later packet
   * - expected number lost in both copies in the check after an open or ordered head
     - no other effect
     - ``ECC_UNCORRECTED``
     - ``ECC_DOUBLE``
   * - descriptor word (table 2 or 3) lost in both copies
     - packet retired without reading its pages, see `Words lost in both copies`_
     - ``ECC_UNCORRECTED`` and ``TX_DISCARDS``
     - ``ECC_DOUBLE``
   * - sink stalled, or in-order head waiting past the stall limit
     - port enters discard
     - ``STALL_EVENTS`` once, ``TX_DISCARDS`` per packet
     - ``STALL`` once, ``EGRESS_DROP`` per packet
   * - destination port disabled with packets in flight
     - packets discarded at the egress
     - ``TX_DISCARDS`` per packet
     - ``PORT_DISABLED`` per packet
   * - unreserved head out of sequence
     - never occurs except for a flow reset without the fence (see `Flow reset`_), handled as described below
     - none
     - ``PROTOCOL``
   * - unexpected acknowledgement at the source
     - never occurs except for a flow reset without the fence (see `Flow reset`_), ignored as described under Acknowledgements
     - none
     - ``PROTOCOL``

An open or ordered head whose sequence number differs from the one its egress
expects is handled as if it were in sequence. It is delivered, or retired in
discard, and acknowledged, ``PROTOCOL`` is reported once with its detail, and
the flow then expects the head's own number plus one. A reserved packet of the
flow that waits in its slot with that number is promoted as after any in-order
head, and the expected number moves on past it.

An ECC event is counted at the node that finds it, once per flit. An error in a
control or header copy held in a router buffer is found when that router reads
the flit, and the router sends both copies re-encoded from the corrected value,
so the error is found only once. The router also keeps coded copies of the type
and routing fields of every buffered flit in a side RAM, and an error in them
is counted as an error in the same copy of that flit, at the same place and VC
and at most once per flit with the flit's own errors. An error in a payload
held in a router buffer is found and corrected where the flit is next written
(the next router's input or the egress landing buffer). Errors in the egress
landing buffer or store are found when the egress reads the flit. The delivery
of a poisoned packet is counted at the destination.

A double-bit payload error cannot be corrected. The check that finds it counts
it and marks the packet, which is then delivered error-marked. In a router or
at the landing buffer input the mark is the poison bit of the flit, and the
payload travels on with the same bad bits. Every later check ignores a
double-bit payload error in a flit whose poison bit is already set, whatever
set it. When the egress reads a payload with a double-bit error from the
landing buffer, it writes the payload into the store with check bits computed
from its data, so the store read counts only errors that arose in the store.
A single-bit payload error and any control or header copy error are counted
in a poisoned flit as in any other. Note that a second double-bit payload
error in a poisoned flit is not counted, because it cannot be told from the
first.

A field of a flit lost in both copies is counted as ``ECC_UNCORRECTED``
and handled as described above for the router and the landing buffer. A
state table word lost in both copies is handled as described under `Words
lost in both copies`_. The birth epoch and the age level are not protected,
and an error in them changes only arbitration.

State tables
~~~~~~~~~~~~

The admission unit and the egress keep their per-flow and per-packet state in
RAM. Every word carries SECDED check bits and is stored in two copies that
receive the same writes, and each read reads both copies at the same address.
A single-bit error in a copy is corrected. A copy with a double-bit error is
not used, and the word is taken from the other copy. In both cases the flow or
packet that owns the word behaves exactly as without the error: its packets
keep their sequence numbers, modes, order and delivery, none is dropped or
error-marked because of it, and other flows are not affected.

=====  ==========  ==================================  ================================================
Table  Unit        Word, per entry                     Read and checked
=====  ==========  ==================================  ================================================
0      admission   next sequence number and sent       when a head of the flow is decided, and (counts
                   counts per mode, per flow           only) when a sequenced acknowledgement of the
                                                       flow arrives
1      admission   acknowledged counts per mode,       as table 0
                   per flow
2      egress      declared pages, source and class,   when the packet is taken from the ready FIFO
                   per descriptor
3      egress      writer progress, per descriptor     as table 2, once its first flit is stored
4      egress      expected number, per flow           when a reserved head of the flow is decided,
                                                       and after an open or ordered head of the flow
                                                       is decided
=====  ==========  ==================================  ================================================

An error is found when such a read takes the damaged copy from RAM, and it is
counted at that node: ``ECC_CORRECTED`` when a copy has a single-bit error and
``ECC_UNCORRECTED`` when a copy has a double-bit error, so a read can count one
of each. The event is ``ECC_SINGLE`` or ``ECC_DOUBLE`` with place 7 and the
table number in the detail. A read that is replaced by the value of a write to
the same word, made in the cycle of the read or in the next cycle, finds
nothing.

A read that finds an error writes the good value back into each damaged copy,
so one fault is counted once. Tables 0, 1 and 4 are kept in one RAM per reader
(head and acknowledgement, selection and check), each with its own two copies
and the same writes, and each RAM writes back its own words. The write-back
waits for the first cycle in which the unit does not write that RAM, so it
never delays a send, an acknowledgement or a decision. Until it is done, later
reads of the word do not count that fault again. A write of the same word while
the write-back waits cancels it, because that write replaces both copies, and
the word then holds the new value. A RAM holds one pending write-back. A read
that finds an error in another word of the same RAM while one is pending counts
it and leaves the word as it is, so its next read finds and counts the error
again and writes it back if no other write-back is pending then. A read of a
word whose write-back is still pending takes the good value held for the
write-back, so the word is not lost when a copy is damaged again before the
write-back is done. Such a new error counts as any other and is added to the
pending write-back. A word damaged in both copies with no write-back pending
has no good value, is not written back, and is found by every read until it is
written again. In particular, an error written into a word is counted exactly
once, by the next read, when that read comes at least four cycles after the
damaged write, the word is not written again before the read or in the cycle
after it, and no other word of the RAM is found damaged while its write-back
waits.

Words lost in both copies
~~~~~~~~~~~~~~~~~~~~~~~~~

A read that finds a double-bit error in both copies of a word, in the RAM of
that reader and with no write-back of the word pending, has lost the word.
Tables 0, 1 and 4 are kept in one RAM per reader, and a good copy in the RAM
of the other reader is not consulted, so a word can be lost at one reader
while the other still holds it. Every read that takes a lost word from RAM
counts in ``ECC_UNCORRECTED`` and raises ``ECC_DOUBLE``, as any read with a
double-bit error does, until the word is written again or its flow is reset.
This includes the reads made for a flow that is already fenced, so a lost word
counts once at every read and not once per fault. Where the lost word belongs
to one flow, that flow is fenced at the unit that read it, and every other
flow keeps its delivery exactly as without the error. A fence stays until the
flow is reset by software (see `Flow reset`_). A fenced flow never delivers a
packet twice or out of order, and every packet of it that is not delivered is
counted and reported.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Table
     - Outcome
     - Counted and reported
   * - 0 or 1, read for a head
     - flow (destination, class) fenced at the source, the frame of that
       head dropped whole at admission without a sequence number
     - ``RX_DROPS``, ``FLOW_FENCED`` with the start bit
   * - 0 or 1, read for a sequenced acknowledgement
     - flow fenced at the source, the acknowledgement absorbed
     - ``FLOW_FENCED`` with the start bit
   * - 4, read for a reserved head
     - flow (source, class) fenced at the destination, the head retired at
       its decision with a sequenced acknowledgement and a release in one
       message
     - ``TX_DISCARDS``, ``FLOW_FENCED`` with the start bit, and
       ``EGRESS_DROP`` (``PORT_DISABLED`` at a disabled port) for the head
   * - 4, read after an open or ordered head
     - no other effect, because that head writes the word again with its own
       sequence number plus one, and the head is not checked for sequence
     - ``ECC_DOUBLE``
   * - 2 or 3, read when the packet is taken from the ready FIFO
     - no flow fenced, the packet retired without reading its pages and its
       store space, descriptor and reservation returned (see below)
     - ``TX_DISCARDS``, ``ECC_DOUBLE``

A flow fenced at the source behaves as follows from the cycle after the read
that lost the word.

* Every later frame of the flow is dropped whole at admission. It takes no
  sequence number, counts in ``RX_DROPS`` and raises ``FLOW_FENCED`` without
  the start bit. It still counts in ``RX_PACKETS`` and ``RX_FLITS``, because
  the ingress counts a packet as it hands it to admission.
* A head of the flow that was waiting at admission is dropped in the same
  way.
* Packets of the flow already sent are delivered as usual, because the egress
  state of the flow is intact.
* Sequenced acknowledgements of the flow are absorbed. They change no table
  and raise no ``PROTOCOL`` event. A release part is applied as usual,
  because the reservation flags are not in the tables.

A flow fenced at the destination behaves as follows for every packet of the
flow decided after the decision that lost the word.

* An open or ordered packet is appended to the ready queue as usual, which
  sends its sequenced acknowledgement, and it is retired when it reaches the
  head of the queue. In discard it is retired at its decision as any other
  head.
* A reserved packet is retired at its decision without store space, with
  its sequenced acknowledgement and release in one message, whether or not
  its number is expected.
* The heads of the flow are not checked for sequence, so a fenced flow
  raises no ``PROTOCOL`` event at the egress.
* Each retired packet counts in ``TX_DISCARDS`` and raises ``FLOW_FENCED``
  without the start bit, in place of ``EGRESS_DROP`` or ``PORT_DISABLED``.
  A start report that was not captured is therefore made good by the next
  packet of the flow, as at the source.

Packets of the flow appended before the fence started are delivered or
retired as without it. No reserved packet of the flow can be waiting in its
slot when the fence starts, because the fence starts at the decision of a
reserved head of the same source, and the source holds one reservation at
the port. The source's window therefore drains, since every packet it sends
is acknowledged. The acknowledgements of a fenced flow can arrive out of
sequence order across modes (a retired reserved packet ahead of its open
predecessor), which the source accepts because it counts per mode. A fenced
flow delivers, in sequence, only packets that were sent before a fence at
the source or appended before a fence at the destination, so any gap in what
it delivers is made of packets that were counted and reported.

The ``FLOW_FENCED`` detail names the flow.

===========  ======================================================================
Bits         Content
===========  ======================================================================
``[15:8]``   destination of the flow at the source, source of the flow at the
             destination
``[7:4]``    class
``[3]``      start, set when this event fenced the flow
``[2:0]``    table number of the lost word when the start bit is set, otherwise 0
===========  ======================================================================

At the source a word of table 0 or 1 is lost when both copies in the RAM of
its reader are damaged, the head RAM for a head and the acknowledgement RAM
for a sequenced acknowledgement. The copies in the other reader's RAM are not
read in its place, so the flow is fenced even when they still hold the word.

The admission unit reports one fence start per cycle. When a head and a
sequenced acknowledgement each start a fence in one cycle, the start of the
head is reported in that cycle and the start of the acknowledgement in the
next cycle, ahead of every other event of the unit in that cycle. A start
found in that next cycle is then reported a cycle late in the same way. At
most one start waits, so when a head and an acknowledgement both start a
fence in the cycle in which a start waits, the start of the acknowledgement
is not reported. Its flow is named when its next frame is dropped.

A word of table 2 or 3 is read when the reader takes its packet from the
ready FIFO. If the word is lost in both copies, the packet is retired at once,
whatever the state of the port, and none of its flits reaches the master port.
Its sequence number was acknowledged when it was appended, so its flow is not
fenced and keeps its delivery. Every page of the store that the packet holds
is freed, an in-order packet returns its share of the in-order region and its
descriptor, and a reserved packet frees its slot and sends its release to its
source, which follows from the slot. Flits of the packet that have not landed
yet are dropped as they land. The packet counts in ``TX_DISCARDS``, and the
``ECC_DOUBLE`` event of the read, with place 7 and the table number, is its
only report. It raises no ``EGRESS_DROP``, because its source and class may be
what was lost. This holds also where they are known (a lost progress word, or a
reserved packet, whose source follows from its slot), so that the report does
not depend on which word was lost. The event therefore does not name the flow
that has the gap. Other packets, including later packets of the same flow, are
delivered exactly as without the error. The port is busy with the retired
packet for at most one cycle per page it holds, so a lost word can delay the
packets behind it by up to 72 cycles.

The pages and region share of such a packet are found from a loss record
that the egress writes with the table words (the declared page count of an
in-order packet and the first and last page of every packet). The record is
protected by SECDED in one copy and is read only for this retirement. A
single-bit error in it is corrected and is not counted, and the outcome is
the same as without it. A double-bit error in the record word that the
retirement needs is not specified, because three copies of one descriptor
are then damaged.

Flow reset
~~~~~~~~~~

A write of ``FLOW_RESET`` names a flow by source, destination and class. It
returns the admission words of the flow at the source and the expected
number of the flow at the destination to the values after reset (sequence
number 0, every count 0, expected number 0) and clears both fences of the
flow. The write takes effect at both tiles in the same cycle, no later than 8
cycles after the end of its access phase, and a damaged word of the flow is
ignored from then on until it is written again. A write that names a source
or a destination not below ``NODES`` changes nothing. The reservation of the
source at the destination is not changed, because it is shared by the four
classes. A release that is still on its way when the flow is reset is applied
as usual.

A write of ``FLOW_FENCE`` names a flow in the same way and fences it at its
source, with the outcome given above for a flow fenced at the source. It
raises no event, and every later frame of the flow is dropped at admission
and raises ``FLOW_FENCED`` without the start bit. Packets of the flow already
sent are not affected. The fence takes effect no later than 8 cycles after
the end of the access phase. A write to a flow that is already fenced changes
nothing, and a write that names a source or a destination not below
``NODES`` changes nothing.

Bit ``d`` of ``DRAINED`` of node ``n`` is 1 when the sequenced
acknowledgement of every packet that source ``n`` has sent to destination
``d``, in any class, has reached the admission unit of ``n``. A packet counts
as sent when its head enters the local router. Because a packet is
acknowledged when it is appended, the bit can read 1 while packets of the
flow still wait at ``d``, up to the count given under Sequence number range
for packets not yet taken at the master port. The bit does not depend on the
admission words of the flows, so it holds for a flow whose words are lost. It
follows a send or an acknowledgement within 8 cycles, and a read of
``DRAINED`` reflects every ``FLOW_FENCE`` write that completed before its
setup phase, so no packet of a flow fenced by such a write is sent after the
value was taken. Once bit ``d`` has read 1 after a flow from ``n`` to ``d``
was fenced at its source, every packet of that flow has been appended to the
ready queue of ``d`` or retired there, so its outcome is fixed and a reset
cannot change it.

Software resets a flow ``(s, d, c)`` after any ``FLOW_FENCED`` report that
names it, with or without the start bit and whichever end reported it. A
start report can be missed, because the error log holds one report and
captures one per cycle, but every later frame or packet of a fenced flow
raises ``FLOW_FENCED`` again, and a fenced flow that carries no traffic
loses nothing. Software therefore clears the log after each capture to find
further fenced flows. The steps are:

1. Stop the frames from port ``s`` to port ``d`` in every class at the source
   line card. The other classes are stopped only so that the status can drain,
   and they need no reset.
2. Write ``FLOW_FENCE`` with ``(s, d, c)``. This stops a flow fenced only at
   the destination, and frames of class ``c`` that were already accepted at
   port ``s`` are dropped at admission and counted in ``RX_DROPS``.
3. Read ``DRAINED`` of node ``s`` until bit ``d`` is 1.
4. Write ``FLOW_RESET`` with ``(s, d, c)``.
5. Clear the error log, which can hold a report of a frame dropped by the
   fence of step 2, and restart the frames from ``s`` to ``d`` at the line
   card, no earlier than 8 cycles after the end of the ``FLOW_RESET`` access
   phase.

Flows between every other pair of ports keep running throughout, and the
other three classes from ``s`` to ``d`` pause from step 1 to step 5. The first packet of
the flow after the reset takes sequence number 0, including a frame of class
``c`` that was accepted at port ``s`` before step 2 and reaches admission
after the reset has taken effect. Packets of the flow that were
appended at the destination before the reset are delivered or retired as
before it, ahead of the packets sent after it.

A reset issued before bit ``d`` has read 1 after step 2, or without the fence
of step 2, leaves the outcome of that flow, and of its source's reservation
at the destination, not specified. Other flows are not affected. Packets of
the flow sent before such a reset can then arrive out of sequence at the
destination and be acknowledged unexpectedly at the source, and both are
reported as ``PROTOCOL``.

Stall and discard
~~~~~~~~~~~~~~~~~

An egress port enters discard when either of these has held for
``STALL_LIMIT`` consecutive cycles:

* TVALID high and TREADY low
* the chosen in-order head has waited for region space or a descriptor

A ``STALL_LIMIT`` of zero disables both. Entry counts one stall event.

On entry the packet whose beat is presented, or whose frame has started on the
master port, is interrupted. A presented beat stays valid until it is
transferred, as the stream rules require, but the packet is retired at once
(its reservation released, its store space and descriptor freed and its later
flits dropped as they land). Every packet in the ready queue is retired too,
including one appended in the cycle of entry. While the port is in discard,
every head decided with the expected number of its flow is retired from the
landing buffers at line rate without using store space, whether it landed
before or after entry, and its later flits are dropped as they land.

A reserved packet that is not yet expected is written to its slot whether or
not the port is in discard, because the slot is its own space and the write
keeps line rate. It stays there until its number becomes expected, and the
state of the port in that cycle decides the outcome. In discard the packet is
appended and dropped at the head of the ready queue, as described under
Reorder store, even if the port has left discard by then. Its flits that have
not landed by then are dropped as they land, and its release does not wait for
them. Outside discard it is appended for delivery. A packet held in its slot at
entry is therefore not retired at entry, and neither is one written to its slot
during discard.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Packet
     - Outcome
     - Acknowledgements
   * - in the ready queue at entry
     - retired
     - release when dropped, if reserved (its sequenced acknowledgement was
       sent when it was appended)
   * - open or ordered, decided in discard
     - retired at its decision
     - sequenced
   * - reserved, expected when decided in discard
     - retired at its decision
     - sequenced and release in one message
   * - reserved, becomes expected in its slot while the port is in discard
     - retired at the head of the ready queue
     - sequenced when appended, release when dropped
   * - reserved, becomes expected in its slot after the port has left discard
     - delivered
     - sequenced when appended, release after delivery

When the held beat has been transferred, a closing beat with TKEEP zero, TDATA
zero, TLAST and the error flag, carrying the interrupted packet's class and
source, ends the frame. If the held beat already carried TLAST, no closing
beat is sent and the interrupted packet counts as delivered when that beat is
transferred. A frame that was open at entry without a presented beat is ended
by a closing beat presented at once. The interrupted packet counts in
``TX_DISCARDS`` and raises an ``EGRESS_DROP`` event, unless its held beat
carried TLAST, in which case it counts as delivered.

The port leaves discard in the first cycle in which it is enabled, no beat is
presented on the master port, the frame open at entry, if any, has been ended
there, the ready queue is empty and no packet is being read from the store.
Packets that are still landing, whether retired or written to their slots,
neither hold the port in discard nor end it. A head decided from the cycle
after exit sees the port out of discard, and a packet decided in discard keeps
its outcome.

While ``PORT_ENABLE`` bit ``n`` is low, egress ``n`` is in discard in the
same way, without stall events, and it leaves discard by the rule above once
the bit is set again.

For the reference model, the outcome of a packet that has not started on the
master port when the port enters discard is fixed when it is appended: at the
decision of its head with the expected number of its flow, or, for a packet
held in its slot, at the slot check that appends it. A packet in the ready
queue at entry, or appended while the port is in discard, is retired. Any
other packet is handled as outside discard, so it is delivered, or dropped if
its error tail arrived before its output started. Packets of a flow are
appended in sequence order, so within one flow the packets retired in one
discard period are consecutive. A packet that counts as retired never appears
at the master port, except the interrupted packet, whose frame is ended as
described above.

Reset and configuration
-----------------------

The fabric has one clock and one synchronous active-low reset, ``rst_n``,
which resets the whole fabric. ``rst_n`` must be low for at least one rising
edge. Reset empties every buffer, queue and store, returns every credit
counter to 16, sets every sequence number and expected number to 0, frees
every reservation, clears the outstanding counts and the heads sent in the
idle periods, sets the cycle counters ``now`` to 0, fills the class 0 token
buckets and returns every register to its reset value. Counters,
``IRQ_STATUS`` and the error log are cleared.

``rst_n`` reaches the logic through two registers, one in the fabric and one
at each unit, so every tile and the register block are reset two edges late,
at as many edges as ``rst_n`` was sampled low, and all of them leave reset at
the same edge. In what follows, edge A is the first rising edge at which
``rst_n`` is sampled low, and edge B is the first rising edge after A at which
it is sampled high. The logic is reset at edges A + 2 to B + 1.

Every ``s_axis_tready``, every ``m_axis_tvalid``, ``pready``, ``pslverr`` and
``irq`` are low from the cycle that ends at edge A to the cycle that ends at
edge B + 1, so no port accepts or offers a transfer while ``rst_n`` is low or
the logic behind it is in reset. These are the cycles meant by "during reset"
elsewhere in this specification. The last transfer before reset is at edge
A - 1. Packets and frames in flight at edge A are lost, and a frame partly
transferred at either side is abandoned without a closing beat.

The cycle that begins at edge B + 1 is the first cycle after reset, and
``now`` is 0 in that cycle. Every ingress asserts TREADY in that cycle, so a
beat presented then is transferred at edge B + 2, and an APB transfer whose
setup phase falls in that cycle completes like any other.

A register write reaches every tile no later than 8 cycles after the end of
its access phase. Configuration changes take effect per packet. The ingress
applies ``PORT_ENABLE`` and ``GAP_LIMIT`` as sampled on a frame's first beat,
routers apply ``xy_only`` per head, and the egress applies ``PORT_ENABLE``
per head. A frame whose first beat is transferred within 8 cycles of the write
may see either value. ``CLASS_WEIGHT``, ``C0_RATE``, ``C0_BURST`` and
``STALL_LIMIT`` apply from the cycle they arrive.

Registers
---------

Register map
~~~~~~~~~~~~

All registers are 32 bits wide at byte addresses on APB. Reserved bits read 0
and ignore writes. Writes honour ``pstrb``, so a byte lane whose strobe is low
is left unchanged.

==========  ======================  ======  ================================  ====================================================
Address     Name                    Access  Reset                             Content
==========  ======================  ======  ================================  ====================================================
0x0000      ``ID``                  RO      0x504B0404 or 0x504B0808          ``{0x504B, MESH_Y[7:0], MESH_X[7:0]}``
0x0004      ``CTRL``                RW      0x00000000                        bit 0 ``xy_only``, bit 1 ``clear_counters``
0x0008      ``PORT_ENABLE_LO``      RW      0x0000FFFF or 0xFFFFFFFF          bit ``n`` enables port ``n``, ports 0 to 31
0x000C      ``PORT_ENABLE_HI``      RW      0x00000000 or 0xFFFFFFFF          bit ``n`` enables port ``32 + n``
0x0010      ``CLASS_WEIGHT``        RW      0x04040404                        weight of class ``c`` in bits ``[8c+7:8c]``
0x0014      ``C0_RATE``             RW      0x00000040                        ``[7:0]`` class 0 rate in 1/256 flit per cycle
0x0018      ``C0_BURST``            RW      0x00000040                        ``[11:0]`` class 0 burst in flits
0x001C      ``STALL_LIMIT``         RW      0x00001000                        ``[19:0]`` stall limit in cycles, 0 disables
0x0020      ``GAP_LIMIT``           RW      0x00000010                        ``[7:0]`` longest legal idle gap in cycles
0x0024      ``IRQ_STATUS``          W1C     0x00000000                        ``[16:0]`` sticky bit per error kind
0x0028      ``IRQ_MASK``            RW      0x00000000                        ``[16:0]`` interrupt enable per error kind
0x002C      ``ERR_LOG0``            RO, WC  0x00000000                        first error since the log was cleared
0x0030      ``ERR_LOG1``            RO      0x00000000                        error reports since the log was cleared
0x0034      ``FLOW_RESET``          RW      0x00000000                        ``[5:0]`` source, ``[13:8]`` destination,
                                                                              ``[17:16]`` class, every write resets that flow
0x0038      ``FLOW_FENCE``          RW      0x00000000                        fields as ``FLOW_RESET``, every write fences that
                                                                              flow at its source
0x003C      ``VERSION``             RO      0x00010000                        ``[31:16]`` major version, ``[15:0]`` minor version
0x0040      ``FAIR``                RW      0x00200028                        ``[11:0]`` fair flit period in 1/16 cycle per flit,
                                                                              ``[22:16]`` largest lead in 16-cycle epochs
0x1000      ``COUNTER``             RO      0x00000000                        counter ``i`` of node ``n`` at
                                                                              ``0x1000 + 64*n + 4*i``
0x2000      ``DRAINED``             RO      0x0000FFFF or 0xFFFFFFFF          drain status of source ``n`` at ``0x2000 + 8*n``
                                                                              for destinations 0 to 31 and ``0x2004 + 8*n``
                                                                              for destinations 32 to 63, one bit per
                                                                              destination
==========  ======================  ======  ================================  ====================================================

Where two reset values are given, the first is for the 4x4 build and the
second for the 8x8 build. In the 4x4 build the port enable bits of ports 16
to 63 read 0 and ignore writes.

Writing 1 to ``CTRL.clear_counters`` clears every counter of every tile, and
the bit reads 0. ``ERR_LOG0`` is cleared, together with ``ERR_LOG1``, by any
write, whatever the data and strobes, which also re-arms the capture.
``ERR_LOG1`` counts error reports and saturates at 0xFFFFFFFF. Counters are
32 bits and wrap.

``FLOW_RESET`` and ``FLOW_FENCE`` read back the value last written. Every
write to either, whatever its strobes, acts on the flow that the register
names after the write (see `Flow reset`_). After reset every bit of
``DRAINED`` of an existing destination reads 1. Bits of destinations not below
``NODES`` read 0, so in the 4x4 build the second word of a node reads 0.

Error log
~~~~~~~~~

===========  ======  ========================================================
Bits         Field   Meaning
===========  ======  ========================================================
``[31]``     valid   an error has been captured
``[28:24]``  kind    error kind
``[21:16]``  node    node that reported the error
``[15:0]``   detail  depends on the kind, see `Error kinds`_
===========  ======  ========================================================

In every cycle each unit reports every error kind it has found in that cycle,
and every kind reported sets its bit in ``IRQ_STATUS``. The log captures the
first error report after it was cleared and holds it until the next write.
When several tiles report in the same cycle, the lowest node is captured, and
within one tile the lowest kind, with the detail of that kind's event. The
fence kind is the exception. A unit reports ``FLOW_FENCED`` ahead of the other
kinds it finds in the same cycle, and the tile captures a ``FLOW_FENCED``
event with the start bit ahead of every other kind, so that the log names the
fenced flow.
``ERR_LOG1`` counts one report for every node and kind reported in a cycle, so
several events of one kind at one node in one cycle count once.

At the ingress, the destination enable is not checked for a destination out of
range, and the body checks of a first beat are not made when its length is out
of range, so neither adds a kind to such a frame.

Error kinds
~~~~~~~~~~~

Each kind has one bit in ``IRQ_STATUS`` and ``IRQ_MASK``.

====  ======================  ===================================  ==========================================
Kind  Name                    Event                                Detail
====  ======================  ===================================  ==========================================
0     ``ECC_SINGLE``          single-bit error corrected           ``[5:3]`` place, ``[2:0]`` VC
1     ``DEST_RANGE``          destination not below ``NODES``      ``[10:8]`` class, ``[7:0]`` destination
2     ``DEST_DISABLED``       destination port disabled            as kind 1
3     ``CLASS_RANGE``         class above 3                        as kind 1
4     ``LEN_RANGE``           length 0 or above 9216               ``[13:0]`` declared length
5     ``SHORT_FRAME``         TLAST before the declared length     beat index
6     ``LONG_FRAME``          no TLAST at the declared length      beat index
7     ``KEEP_HOLE``           TKEEP hole                           beat index
8     ``GAP``                 idle gap longer than ``GAP_LIMIT``   beat index
9     ``ECC_DOUBLE``          double-bit payload error, a field    as kind 0
                              lost in both copies, or a
                              double-bit error in a state
                              table copy
10    ``HDR_COPY``            one copy unusable, other used        as kind 0
11    ``ERROR_DELIVERY``      packet delivered error-marked        ``[15:8]`` source, ``[7:4]`` class
12    ``EGRESS_DROP``         packet retired without delivery      as kind 11
13    ``STALL``               port entered discard by a stall      as kind 11, for the interrupted packet
14    ``PORT_DISABLED``       frame or packet dropped at a         as kind 1 at the ingress, as kind 11
                              disabled port                        at the egress
15    ``PROTOCOL``            unreserved head out of sequence at   as kind 11 at the egress, see below at
                              the egress, or unexpected            the source
                              acknowledgement at the source
16    ``FLOW_FENCED``         flow fenced after a lost state       see `Words lost in both copies`_
                              table word, or frame dropped or
                              packet retired for a fenced flow
====  ======================  ===================================  ==========================================

The head-check details repeat TUSER bits of the frame's first beat. The beat
index of a body error is the index, counted from 0, of the beat on which the
error was found, and for a gap the number of beats transferred before it. In
the ECC details, place 0 to 4 is the router input port (local, east, west,
north, south), place 5 the egress landing buffer and place 6 the egress store,
where the VC field is 0. Place 7 is a state table, and the VC field holds the
table number (see `State tables`_). In the egress details, bits ``[3:0]`` are not
specified, and a ``STALL`` event with no interrupted packet has source and
class zero. A ``PROTOCOL`` event at the source carries the acknowledging node
in ``[15:8]``, the class in ``[7:4]``, the sequenced and release bits of the
message in ``[3]`` and ``[2]`` and its mode in ``[1:0]``. Other unused detail
bits are zero.

``EGRESS_DROP`` is raised for every packet retired without delivery at an
enabled port, whether it ended with an error tail or was discarded.
``PORT_DISABLED`` takes its place at a disabled port. Two retirements are
reported otherwise (see `Words lost in both copies`_): a packet of a flow
fenced at the destination before its decision raises ``FLOW_FENCED`` without
the start bit, and a packet retired because a descriptor word was lost raises
only the ``ECC_DOUBLE`` event of that read.

Interrupt
~~~~~~~~~

A status bit is set by every reported event of its kind at any node, and a
write of 1 clears it. When an event and the clear meet in one cycle, the bit stays set.
``irq`` is a registered output equal to the OR of ``IRQ_STATUS & IRQ_MASK``,
so it follows a change of either register one cycle later.

Counters
~~~~~~~~

=====  ======================  ============================================================
Index  Name                    Counts at its node
=====  ======================  ============================================================
0      ``RX_PACKETS``          packets handed by the ingress to admission, error-tailed ones included
1      ``RX_FLITS``            flits of those packets, error tails included
2      ``RX_DROPS``            frames dropped whole at the ingress or at admission for a fenced flow
3      ``RX_ERROR_TAILS``      packets closed with an error tail
4      ``TX_PACKETS``          packets delivered whole, with or without the error flag
5      ``TX_FLITS``            beats of packet data transferred, closing beats excluded
6      ``TX_ERROR_PACKETS``    packets delivered whole with the error flag
7      ``TX_DISCARDS``         packets retired without being delivered whole
8      ``ECC_CORRECTED``       flits and state table reads in which a single-bit error was corrected
9      ``ECC_UNCORRECTED``     flits poisoned or with a field lost in both copies, and state table reads that found a double-bit error
10     ``HDR_REPAIRS``         flits in which one copy was replaced by the other
11     ``STALL_EVENTS``        entries into discard by a stall
12     ``ADMIT_WAITS``         packets that waited at admission
13     ``RESERVED_SENT``       packets sent reserved
14     ``ORDERED_SENT``        packets sent ordered
15     ``OPEN_SENT``           packets sent open
=====  ======================  ============================================================

At every node the frames dropped at admission for a fenced flow are
``RX_PACKETS`` less the sum of counters 13 to 15, and they are also counted in
``RX_DROPS``. Once traffic has drained, the sum over all nodes of counters 13
to 15 equals the sum of ``TX_PACKETS`` and ``TX_DISCARDS``. The mode of a packet and whether it
waits depend on acknowledgement timing, so of counters 12 to 15 only the sum
of 13 to 15 follows from what is seen at the ports. A counter reflects an
event within 16 cycles of it, and every counter is exact after the fabric has
been idle for 64 cycles. A read returns the value of one cycle of its access,
so it includes every event 16 or more cycles before its setup phase.

APB behaviour
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - read of any register below 0x1000, or write of a writable one
     - no wait states
   * - read of a counter or of ``DRAINED`` of an existing node
     - up to 16 wait states, then the value
   * - write to ``ID``, ``ERR_LOG1``, ``VERSION``, a counter or ``DRAINED``
     - ``pslverr``, no wait states, no effect
   * - any address not in the map, including counters and ``DRAINED`` of nodes not below ``NODES`` and unaligned addresses
     - ``pslverr``, no wait states, no effect, ``prdata`` zero

``prdata`` is valid in the access phase in which ``pready`` is high and is zero
for writes. ``pready`` is low during reset.

Simultaneous events
-------------------

Where requests meet on one resource, the outcome is as follows.

=======================================================  ==============================================================
Requests                                                 Outcome
=======================================================  ==============================================================
packets of one flow                                      delivered in sequence
packets of different flows at one egress                 order free, within the progress bound
packets of one source to different destinations          order free
several sources sending to one port in several classes   arbitration tiers decide, order free
stall entry while the held packet has an error tail      retired by discard, closing beat rules apply
error tail and the start of output in one cycle          free, as for any error-tailed packet
port disabled while a frame to it is in flight           free per packet, consecutive within a flow
discard entry and an append in the same cycle            retired with the ready queue
discard exit and an append in the same cycle             free, consecutive within a flow
register write while a frame starts                      either value within 8 cycles of the write
error report and ``IRQ_STATUS`` clear of the same kind   bit stays set
error report and a write of ``ERR_LOG0``                 the new report is captured
reports from several tiles in one cycle                  lowest node captured, each counted in ``ERR_LOG1``
counter increment and ``clear_counters``                 increment may be lost, free
counter increment and a read of that counter             value before or after the increment, free
``FLOW_RESET`` before the flow has drained               not specified for that flow and its source's reservation
lost word at an acknowledgement and a head of its flow   head sent as usual, the fence holds from the next cycle
error reports of several kinds at one node in one cycle  each kind set and counted in ``ERR_LOG1``, lowest kind captured
state table write-back and a write of the same word      write kept, write-back dropped
release and a reserved head sent to its node             unexpected when in the head's cycle or the cycle before
=======================================================  ==============================================================

Known limitations
-----------------

* While a port stops draining, or trickles one beat per stall interval,
  traffic between other ports that shares its escape VCs can be delayed by up
  to about ``STALL_LIMIT`` cycles per stall event. This applies to a flow with
  packets outstanding on the stalled escape VCs, whose next packets are sent
  ordered behind them. It also applies to a flow that is not idle while the
  stall holds escape VCs beyond its source's router but not the escape VC of
  its class on the source's local link.
* A sink that drains more slowly than 1088 beats per ``STALL_LIMIT`` cycles can
  be put into discard by the region wait, although it drains.
* A packet waiting at admission holds TREADY of its source low, so later frames
  from that source to other destinations wait behind it.
* A flow that has been idle sends its next packet open, so a second packet
  within the acknowledgement round trip is sent reserved (or waits, at the own
  port) and a third waits. A source that starts sending short frames to many
  idle flows can therefore wait about once per flow before its flows settle in
  ordered mode.
* Age levels count 16-cycle epochs and saturate at 2047 (32,752 cycles), and
  the 12-bit birth epoch wraps every 65,536 cycles. Heads that have waited
  32,752 cycles or more tie at level 2047 and are served by round robin,
  whatever the share of their class, so oldest-first order holds only for
  waits below 32,752 cycles. A hot spot of 288-flit packets from 63 sources
  gives a fair wait of 18,144 cycles in one class. With the same hot spot in
  every class, classes 1 to 3 receive 0.1875 of the port with the reset values
  and wait up to 96,768 cycles (290,304 with ``C0_RATE`` 192), and most of
  their heads tie at 2047. A packet that reached 2047 at a VC front keeps it
  at later routers, every flit of it, and a flit that arrives at 2047 keeps it
  however long it waits in its VC. A head held at admission until 3,968 epochs
  (63,488 cycles) after its birth enters its first router at level 0. A flit
  that arrives below 2047 misreads when it first comes to two places behind
  its VC front at an age of 3,968 epochs or more, or 5,120 epochs or more when
  it arrived at 1024 or more (Classes and arbitration). The shortest such wait is
  2,945 epoch steps (just over 47,104 cycles), for a flit that arrived at
  level 1023. In an escape VC a flit waits behind any earlier packets as well
  as behind the body of one, so an escape VC behind a head of the hot spot
  above can give such a wait. It then reads 0 for at most 128 epochs, or a level from its wrapped
  birth, and afterwards ranks as if it had waited ``d - 4096`` epochs. Such
  waits are bounded only by conditions 2 and 3 of the progress bound.
* ``ERR_LOG1`` counts reports, not events, and can be lower than the sum of
  the error counters.
