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
packet from this port that waits for space, and while the ingress buffer is
full. Frames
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
``epoch``     1     epoch of the flow at the source (see `Flows and routing
                    modes`_), not read by routers
``mode``      1     routing mode: open 0, ordered 1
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

Every packet takes a minimal path. At every router, the head of an open
packet may leave on the adaptive VC of its class on any productive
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

The reader of the egress applies the same tiers to whole packets when it
chooses the class of its next packet among the four class ready queues (see
`Reorder store`_), because at a loaded port the order in which packets leave
the store decides the flit slots of the port. There the bucket gains
``C0_RATE / 256`` flit for every flit sent on the port, up to ``C0_BURST``
flits, and starts full after reset. The weighted round robin counts declared
lengths, and a class of weight 0 is served only when no class of nonzero
weight has a packet ready. A class 0 packet is in profile when the bucket
holds its declared length or is full. A class 0 packet chosen in profile is
charged its declared length, so the bucket can go below zero by less than one
packet, and one chosen out of profile costs the bucket nothing. A class takes
part in the choice from the cycle its packet is appended, whether or not the
packet's flits have landed, so the reader never holds the port for a class
that has no packet in its queue. Within a class the packets leave in append
order.

The shares below hold over a window in which the master port transfers ``T``
flits and every class has a packet in its ready queue whenever the reader
chooses. ``W`` is the sum of the weights and ``L`` is the longest packet in
flits.

=============  ==================================================================
Class          Flits in the window
=============  ==================================================================
``c > 0``      at least ``(1 - C0_RATE/256) * w_c / W * T - W - 2 * L -
               w_c / W * (C0_BURST + L)``
0, first tier  at most ``C0_RATE/256 * T + C0_BURST + L``
0, total       at most the first tier and ``w_0 / W`` of the rest, and at least
               ``(C0_RATE/256 + (1 - C0_RATE/256) * w_0 / W) * T - W - 2 * L``
               when ``C0_BURST`` is at least ``L + C0_RATE/256 * (L + 4)``
=============  ==================================================================

The term ``w_c / W * (C0_BURST + L)`` is the part of the weighted tier that
class 0 can take with a full bucket at the start of the window and one packet
of debt at its end. The bucket stops gaining while it is full. While class 0
has a packet ready, the bucket is below that packet's length whenever the
reader starts a packet of another class, and it gains at most
``C0_RATE/256 * (L + 4)`` flits before the next choice, so under the condition
of the table it does not fill and no gain is lost.

Which packets are in the store is decided at the sources, because a packet
enters the mesh only into space its source holds (see `Destination space`_).
The standing share of a source is used by its frames in the order they are
accepted at its port, whatever their class, and the pool is granted by the
weighted round robin over classes in pages. The shares of the table are
therefore guaranteed only while every class keeps a packet ready at the
reader. A class whose packets wait at admission behind those of other classes,
or whose sources hold no free space at the port, can receive less than its
share of the port although its frames wait at the sources. When the pool
limits the port, as for a hot spot of long packets, the classes share the
port by the pages granted to them.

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

Flows and routing modes
~~~~~~~~~~~~~~~~~~~~~~~

Frames dropped at the ingress take no sequence number. Every other packet
takes the next 12-bit sequence number of its flow at the source, counting from
0 after reset or a flow reset and wrapping at 4096. A packet enters the mesh
only into reorder store space that its source already holds at the
destination (see `Destination space`_), so the admission unit waits only for
space. A head is sent in the cycle in which the admission unit decides it,
which is the cycle before its first flit is on the local link. A packet is
outstanding from that cycle until its acknowledgement reaches the source.

Every flow also has a 1-bit epoch, held in the admission unit of its source
and in the egress of its destination. It is 0 after reset, and a
``FLOW_RESET`` of the flow toggles it at both ends in the cycle in which the
reset takes effect. The admission unit puts the present epoch of the flow into
every head it sends.

The mode of a packet chooses its route and nothing else. A packet is sent
open, on the adaptive VC of its class, when no packet of its flow is
outstanding, and ordered, on the escape VC of its class, otherwise. The
ordered packets of a flow share one path of FIFO channels, but an ordered
packet can overtake the open packet before it, so packets of a flow can reach
the egress out of sequence. The egress restores the order of every flow by
sequence number (see `Reorder store`_).

Destination space
~~~~~~~~~~~~~~~~~

The reorder store of every destination is divided among the sources in pages
of 4 flits. Each source holds a standing share at every destination, and the
rest of the store is the pool of the destination, from which a source leases
pages while it needs more than its share.

.. list-table::
   :header-rows: 1
   :widths: 34 36 15 15

   * - Figure
     - Rule
     - 4x4 build
     - 8x8 build
   * - Cost of a packet of ``n`` flits (declared length)
     - ``max(2, ceil(n / 4))`` pages
     - 2 to 72
     - 2 to 72
   * - Standing share of each other source, ``share_pages(NODES)``
     - ``floor((256 - 72 - 2) / (NODES - 1))`` pages
     - 12
     - 2
   * - Standing share of the own port, ``OWN_SHARE_PAGES``
     - 2 pages
     - 2
     - 2
   * - Pool, ``pool_pages(NODES)``
     - ``256 - (NODES - 1) * share - 2`` pages
     - 74
     - 128
   * - Descriptors per egress, ``DESCRIPTORS``
     - ``256 / 2``
     - 128
     - 128

Source ``s`` holds ``held = share + lease`` pages at destination ``d``, where
``share`` is its standing share there and ``lease`` is the number of pages
granted to it from the pool of ``d`` and not yet returned. Its ``used`` pages
are the costs of its packets sent to ``d`` and not yet acknowledged, and its
``free`` pages are ``held - used``. The admission unit keeps ``lease`` (8
bits), ``used`` (9 bits) and a request flag per destination. The egress keeps
the free pages of its pool, the lease and a recall flag of every source, and
at most one pending request per source.

At every destination, in every cycle, the pages held by all sources and the
free pages of the pool add up to 256. Pages in a GRANT or RETURN on its way
belong to neither end, so a grant counts at the source from the cycle it
arrives and a return counts in the pool from the cycle it arrives. The pool
is never below 0 free pages, and at every source ``used`` never exceeds
``held`` and ``lease`` never exceeds the pool size. The pool can always grant
a packet of the largest cost.

The admission unit of ``s`` follows these rules at every destination ``d``,
where ``c`` is the cost of the head decided and ``POOL`` the pool size.

1. A head is sent in the cycle it is decided when ``free >= c``, and ``c`` is
   added to ``used``. Otherwise the head waits, holding TREADY of its port
   low, counts once in ``ADMIT_WAITS``, and is sent in the first cycle in
   which ``free >= c``.
2. When no request of ``s`` at ``d`` is outstanding, a request is made in the
   decision of a head that does not fit, and in the decision of a head that
   is sent and leaves ``free`` below its own cost ``c``. In that decision the
   source first returns ``r = min(lease, free)`` pages, with a RETURN when
   ``r`` is above 0, and then sends a REQUEST with the class of the head for
   ``need = min(72, POOL - lease, max(c - free, share + lease))`` pages. Both
   ``free`` and ``lease`` are counted after the send, if the head was sent,
   and after the return. A request is made only when a grant could cover the
   head, that is when ``free + POOL - lease >= c``, a sum that the return does
   not change. Otherwise nothing is returned or asked, and the head waits for
   the acknowledgements of the earlier packets of its source at ``d``, which
   free enough pages because ``share + POOL`` is at least 72.
3. A request is outstanding from its decision until its GRANT arrives, whether
   or not its head has been sent by then. A GRANT of ``g`` pages adds ``g`` to
   ``lease``. A grant that arrives after its head was sent, or after the head
   was dropped by a fence, only raises the lease.
4. The source also returns ``r = min(lease, free)`` pages, with a RETURN when
   ``r`` is above 0, after an acknowledgement from ``d`` that carries the
   wanted flag and when a RECALL from ``d`` arrives, whether or not a request
   is outstanding. When a head to ``d`` fits and waits only for a VC credit,
   such a return leaves its cost, ``r = min(lease, free - c)``, so the pages
   that a grant brought for it stay with it. It returns lease at no other time, so a source keeps its
   free lease while no other source needs it.
5. A decision and an arriving ACK, GRANT or RECALL of the same destination in
   one cycle both act. The decision acts first, and the message sees the
   change made by the decision. A waiting head is decided again in every
   cycle, and the admission unit takes at most one message per cycle, so a
   head that a grant covers is sent before a later message of its
   destination can return the granted pages.

A request made after a send lets a stream ask ahead of its next packet.
Asking for at least ``share + lease`` doubles the holding of a source that
keeps running short, from 12 to 24, 48 and 86 pages in the 4x4 build and
from 2 to 4, 8 and so on up to 130 pages in the 8x8 build, so a stream
reaches the holding that its round trip needs after a few requests.

When a waiting head asks, either ``lease`` or ``free`` is 0 after the
return. When ``lease`` is 0, nothing is returned until the grant arrives, so
``free`` only grows while the head waits. When ``free`` is 0, later returns
take only pages freed after the request, and ``need`` covers ``c``. Because a request is made only when
``POOL - lease`` covers ``c - free``, ``need`` is never below ``c - free``. In
both cases ``free`` is at least ``c`` when the grant arrives, and the head is
sent then at the latest. A waiting head is also sent before the
grant arrives when acknowledgements free enough pages.

Every change of the space state at the source, and of the pool and leases at
the destination, is made when its event is handled (a decision or an arriving
message). The message it causes then waits in the queue of its endpoint, and
the RETURN of a decision is sent before its REQUEST.

The grant unit of ``d`` follows these rules.

1. It chooses one pending request at a time and holds it until the pool has
   ``need`` free pages. It then sends a GRANT of ``need`` pages to the source
   of the request, takes ``need`` from the pool, adds it to the lease of that
   source and chooses the next request.
2. A RETURN of ``r`` pages adds ``r`` to the pool and takes ``r`` from the
   lease of its source.
3. While the chosen request does not fit, every acknowledgement that ``d``
   sends to a source other than the chosen one carries the wanted flag, and
   no other acknowledgement does. The chosen source keeps its pages, because
   its own lease never stands between its request and the pool.
4. While the chosen request does not fit, the grant unit sends a RECALL to
   every source other than the chosen one whose lease at ``d`` is above 0, at
   most one RECALL per cycle and at most one per source for each chosen
   request. The recall flag of a source is set when its RECALL is made, or
   when an acknowledgement with the wanted flag is sent to it, because that
   acknowledgement makes the source return as a RECALL would. Every flag is
   cleared when the next request is chosen. The conditions are
   taken in the cycle the RECALL is made, so a RECALL can reach a source
   whose lease has since been returned, which then returns nothing.
5. Requests are chosen by weighted round robin over classes, with class ``c``
   receiving ``CLASS_WEIGHT`` field ``c`` pages per round, and by round robin
   over sources within a class. Each class has a quota in pages, 0 after
   reset. The classes of nonzero weight that have a pending request and a
   positive quota are served in round-robin order from a pointer, which stays
   on a class until its quota is spent or it has no request pending. The need
   of a request chosen so is taken from the quota of its class, so a quota
   never falls below -71. When no class of nonzero weight with a pending
   request has a positive quota, every quota gains its class weight, up to
   the weight. A class of weight 0 is chosen only when no class of nonzero
   weight has a pending request, never gains quota and is not charged for its
   choices. Within a class the sources are served in node order, from the
   source after the one last chosen in that class.

The grant unit works in the same way while the port is in discard or
disabled. No lease grows while the chosen request waits, because only that
request can be granted, so one RECALL per source is enough.

A pending request of class ``c`` of nonzero weight ``w_c`` is therefore chosen
after at most ``NODES - 1`` choices of its own class, with at most
``ceil(72 / w_c)`` refills of the quotas between two choices of its class. Over
a window in which every class has a request pending at every choice, class
``c`` receives at least ``w_c / W`` of the ``G`` pages granted in the window,
less ``2 * w_c + 499`` pages, where ``W`` is the sum of the weights.

Acknowledgements and space messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The egress of every destination and the admission unit of every source
exchange five kinds of message on the acknowledgement mesh, which is separate
from the data mesh. Each node has two endpoints on it, the admission unit and
the egress. Each endpoint sends at most one message per cycle and always
accepts the messages that reach it. The egress sends from its acknowledgement
queue and from its grant unit (GRANT and RECALL) through one message port,
taking the two in round robin when both have a message, so neither waits
more than one cycle for the other. An acknowledgement takes its wanted flag
in the cycle it is chosen for the port, so a RECALL that leaves ahead of an
acknowledgement queued before it never meets an older flag. Messages are
routed in XY order, so the messages from one endpoint to another arrive in
the order they were sent.

.. list-table::
   :header-rows: 1
   :widths: 11 22 35 18 14

   * - Kind
     - From, to
     - Sent
     - ``pages``
     - ``cls``
   * - ACK
     - egress of ``d`` to admission of ``s``
     - once for every packet, when it is delivered or retired without
       delivery
     - cost of the packet
     - class of the packet
   * - GRANT
     - egress of ``d`` to admission of ``s``
     - when the chosen request of ``s`` fits in the pool
     - ``need`` of the request
     - class of the request
   * - REQUEST
     - admission of ``s`` to egress of ``d``
     - when no request of ``s`` at ``d`` is outstanding and a head to ``d``
       does not fit, or is sent and leaves less free space than its cost
     - ``need``
     - class of the head
   * - RETURN
     - admission of ``s`` to egress of ``d``
     - with a request, after an acknowledgement that carries the wanted flag,
       and on a RECALL (see `Destination space`_)
     - lease pages returned
     - 0
   * - RECALL
     - egress of ``d`` to admission of ``s``
     - while the chosen request of another source does not fit, once per
       chosen request, when ``s`` holds lease at ``d``
     - 0
     - 0

A message is 26 bits, listed from the most significant bit down.

==========  ====  ============================================================
Field       Bits  Content
==========  ====  ============================================================
``dest``    6     node the message is routed to
``origin``  6     node that sent it
``kind``    3     ACK 0, GRANT 1, REQUEST 2, RETURN 3, RECALL 4
``cls``     2     class
``pages``   8     pages, as in the table above
``wanted``  1     set in an ACK sent while a chosen request of the
                  destination does not fit, 0 in every other message
==========  ====  ============================================================

A packet counts as delivered when its last flit is read from the reorder
store, or, for a one-flit packet sent past the store, when the reader takes
it. Its descriptor and pages are freed and its acknowledgement is queued in
that cycle, before the frame is taken at the master port. The output stage
behind the store holds at most 5 beats (4 in the beat queue, counting the beat
returning from the store read, and 1 in the output register), so at most 5
packets of a port have been acknowledged and not yet taken at the port. A
packet is retired without delivery when it is discarded, dropped after an
error tail, retired as behind its expected number, retired by a flow reset or
a fence, or retired after a lost descriptor word. Every packet sends exactly
one acknowledgement. A packet keeps at least 2 pages of its source until its
acknowledgement arrives, so at most 128 acknowledgements of one destination
are queued at its egress or on their way.

An acknowledgement has two parts at the source. The space part returns its
pages from ``used`` to ``free`` at the acknowledging destination. The flow
part takes one from the outstanding count of the flow of the named
destination and class. The two parts are checked and applied separately.

A message that the state of its receiver does not allow comes from a fault of
the sender or of the acknowledgement mesh, or from a flow reset without the
fence (see `Flow reset`_). The receiver leaves its state unchanged for the
unexpected part, applies any expected part, and reports ``PROTOCOL``. Other
flows, sources and destinations are not affected.

==========  ====================  ============================================
Receiver    Message               Unexpected when
==========  ====================  ============================================
admission   ACK, space part       its pages exceed ``used`` at its origin
admission   ACK, flow part        no packet of the flow (origin, class) is
                                  outstanding
admission   GRANT                 no request of the source at its origin is
                                  outstanding, or ``lease`` plus its pages
                                  would exceed the pool size
admission   RECALL                never
egress      REQUEST               a request of its origin is pending or
                                  chosen, or ``need`` is 0 or above 72
egress      RETURN                its pages exceed the lease of its origin
==========  ====================  ============================================

The pages of an acknowledgement whose flow part is unexpected therefore still
return to ``free``, and no space is lost at the source. The outcome of an
unexpected flow part is not specified when a head of the same flow is sent to
the router in the cycle in which the acknowledgement reaches the admission
unit or in the next cycle, because the two meet in the tables.

Reorder store
~~~~~~~~~~~~~

Each egress holds a reorder store of 1024 flits (32 KiB) in 256 pages of 4
flits and 128 descriptors. The store writes one flit and reads one flit every
cycle whatever the packet boundaries.

Every head passes one decision stage, one head per cycle, and is taken at its
decision whatever the state of the store, because its source holds space for
it. A taken head gets a descriptor, and its flits are written as they land
into pages from the free page list, at most its cost in pages. Neither the
pages nor the descriptors can run out, because the space held at a
destination and its pool add up to 256 pages and every packet costs at least
2.

The egress keeps the expected number and the epoch of every flow (source and
class), both 0 after reset. At its decision a head is checked in this order:

1. A head of a flow fenced at the destination is retired without further
   checks (see `Words lost in both copies`_).
2. A head whose ``epoch`` differs from the epoch of its flow is stale. It is
   retired as a behind head is (see the table below), and the expected number
   does not change.
3. A head whose number is held by a packet of its flow that waits, is due
   for promotion or is being promoted is retired as behind, because only one
   packet per number of a flow is ever appended.
4. Any other head is compared with the expected number of its flow, with
   ``a = (seq - expected) mod 4096``.

=================  ===========================================================
``a``              Head
=================  ===========================================================
0                  expected, appended to the ready queue of its class, and
                   the expected number advances by one
1 to 2048          ahead, waits in its pages with its descriptor
2049 to 4095       behind, unexpected, retired at its decision with its
                   acknowledgement, ``PROTOCOL`` reported, expected number
                   unchanged
=================  ===========================================================

In discard an expected head is retired instead of appended (see `Stall and
discard`_).

After every append or retirement of an expected packet, the waiting packet of
the same flow that holds the new expected number, if there is one, becomes
expected and is promoted. A promoted packet is appended, or retired when the
port is in discard, and the expected number advances again. The egress
promotes at most one waiting packet per cycle, beside the head decided in
that cycle, and a promotion of the flow of that head waits one cycle, so a
head is never compared with an expected number that changes in its own
cycle. A chain of waiting packets of one flow is promoted at up to one
packet per cycle. When waiting packets of several flows are due, the order is free,
and every waiting packet is promoted within 128 cycles of the append or
retirement of the packet before it in its flow. The expected number never
skips a packet, so a retirement never leaves a gap in what follows it. A
promotion sets the expected number to the number of the promoted packet plus
one, and because no two packets of a flow wait with the same number, it never
moves the expected number back.

There are four ready queues, one per class, and each keeps its packets in
append order. The reader chooses the class of its next packet by the tiers of
the egress (see `Classes and arbitration`_) and takes the oldest packet of
that class. A packet is read cut-through, so its frame can start before its
last flits have landed. A packet whose error tail arrived before its output
started is retired when the reader takes it, instead of delivered.

No state of the store blocks the packet it waits for
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take an egress ``d`` and a flow whose expected packet ``E`` has not yet been
appended or retired. The argument has seven steps.

1. Every packet taken by the egress owns its space. Its source had free pages
   for its cost when it sent the head and keeps them until the
   acknowledgement arrives, so the packets that hold space at ``d`` never need
   more than the 256 pages and 128 descriptors of the store. Every head is
   therefore taken at its decision, and the store writes one flit per cycle,
   which is the rate of the link into the egress, so the landing buffers
   always drain.
2. The mesh never waits for a store. The escape network drains by induction
   in XY order, because the link into every egress drains (step 1), and every
   adaptive packet can fall back to the escape VC of its class at every
   router. Every packet in the mesh therefore reaches its egress.
3. A waiting packet waits only for earlier packets of its own flow. Each of
   them was sent before it and is either in the mesh, which it leaves by step
   2, or already taken at ``d``. So ``E`` reaches ``d`` and is appended, or
   retired, at its decision, and the waiting packets behind it are promoted
   one by one, each within 128 cycles of the one before.
4. The ready queues drain at the rate of the sink, or by discard once the
   sink has stopped for ``STALL_LIMIT`` cycles. A packet being read waits only
   for its own later flits, which arrive by step 2. The reader serves every
   class that has a packet ready, except that a class of weight 0 is served
   only when no class of nonzero weight has one. With ``STALL_LIMIT`` 0 a
   stopped sink holds its packets, and only the sources that send to it wait
   for it.
5. A chosen request at ``d`` waits only for pool pages that come back without
   a new grant, because only the chosen request can be granted. Its need is
   at most the pool size less the lease of its own source, which cannot grow
   while it waits, so it needs no page of that lease. A pool page that is not
   free is in a RETURN on its way, which arrives, or in the lease of a source.
   A page leased to a source ``s`` other than the chosen one is (i) used by a
   packet of ``s`` to ``d``, which is delivered or retired by steps 2 to 4
   and whose acknowledgement carries the wanted flag, so ``s`` returns its
   free lease, or (ii) free at ``s``, which returns it when the RECALL of the
   choice arrives. The grant unit sends the RECALLs one per cycle and each
   waits at most one cycle for the acknowledgement queue, so all of them are
   sent within ``2 * NODES`` cycles of the choice. A RECALL follows on the
   same path every GRANT sent to ``s`` before it, so it also finds a lease
   granted just before the choice. A source can send into free lease until
   the RECALL or the first acknowledgement with the wanted flag reaches it,
   and those packets come back by (i) in turn. After that it holds no free
   lease at ``d`` while the request waits, because every later
   acknowledgement carries the wanted flag, and it sends only into its share.
   The chosen request is therefore granted once the packets that held pages
   at ``d`` when it was chosen, and those sent to ``d`` before their source
   received the RECALL or an acknowledgement with the wanted flag, have been
   acknowledged and the returns have arrived.
6. Every pending request is chosen after a bounded number of choices, by the
   weighted round robin (see `Destination space`_). A request of a class of
   weight 0 is chosen only when no class of nonzero weight has a request
   pending, so its wait is bounded only by the requests of the other classes.
7. A head waiting at admission is sent at the latest when the grant of its
   request arrives, because ``free`` plus the grant covers its cost (see
   `Destination space`_). A head that no grant could cover makes no request
   and is sent at the latest when the acknowledgements of the earlier packets
   of its source at ``d`` have arrived, and those packets drain by steps 2
   to 4. Its request is sent at its first decision, or, when its
   source already has a request outstanding at ``d`` for an earlier head,
   when the grant of that request arrives.

The store of ``d`` therefore waits only for the mesh and for its sink, the
mesh never waits for a store, and a source waits at admission only for the
packets at ``d`` to drain and for the grants chosen before its own. A full
store holds only packets in the ready
queues and waiting packets whose predecessors are on their way, and none of
them waits for a packet that cannot arrive.

Sequence number range
~~~~~~~~~~~~~~~~~~~~~

The egress compares 12-bit numbers modulo 4096 and lets a head up to 2048
ahead of the expected number wait, which is safe while the packets of one
flow in the fabric span at most 2048 numbers. They do, by a wide margin.

* Every outstanding packet of a flow holds at least 2 pages of its source at
  the destination, and a source holds at most ``share + pool`` pages there (86
  in the 4x4 build and 130 in the 8x8 build, and 76 and 130 at the own port).
  At most 43 packets of a flow are outstanding in the 4x4 build and 65 in the
  8x8 build.
* A packet is acknowledged when its last flit is read from the store, and the
  output stage holds at most 5 more packets of the port.
* At most one more packet of the flow waits at admission.

At most 49 packets of one flow are in the fabric at any time in the 4x4 build
and 71 in the 8x8 build.

Progress bound
~~~~~~~~~~~~~~

Every packet whose destination drains is delivered or retired within the bound
below. The bound is generous so that a testbench can use it as a watchdog. It
has a part for the wait at admission for space, which is bounded by events at
the destination and on the acknowledgement mesh, and a part for the rest.

The fabric is said to drain at interval ``R`` when every sink, whenever its
TVALID is high, raises TREADY at least once in every ``R`` cycles, and every
source presents each next beat of a frame within ``R`` cycles after the
previous beat was transferred, not counting the idle cycles that end a frame
with a ``GAP`` error. Take a packet ``P`` of class ``c`` with ``n``
flits, cost ``p`` and ``H`` hops. Its first beat is presented at the ingress
at cycle ``t_p`` and transferred at cycle ``t_in``. A packet is said to be
ahead of ``P`` when it goes to the same destination, of any class and source,
is neither delivered nor retired at ``t_in``, and meets one of these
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

* ``A`` be the number of cycles in which the head of ``P`` waits at admission
  for space, 0 when it fits at its decision
* ``Y`` be the number of flits in the packets ahead of ``P``, ``P`` excluded
* ``K`` be ``W / w_0`` for class 0 and
  ``(W / w_c) * 256 / (256 - C0_RATE)`` for the other classes, where
  ``W = w_0 + w_1 + w_2 + w_3`` and ``w_c`` is at least 1
* ``S`` be the number of stall events at other ports between ``t_in`` and
  the delivery of ``P``

Then the last beat of ``P`` is transferred, or ``P`` is retired, no later than
cycle::

  t_in + A + 8*H + 256 + C0_BURST
       + K * R * (n + Y + 1024 + 288*(H + 2))
       + S * STALL_LIMIT

``A``, ``Y`` and ``S`` can grow while ``P`` waits, so a watchdog compares the
cycle with the bound evaluated on the counts so far. The bound holds for
every packet when ``STALL_LIMIT`` is 0 or at least ``R``, so that a draining
port is never put into discard. With the reset values this allows ``R`` up to
4096, and ``K`` is 4 for class 0 and about 5.33 for the other classes.

The wait ``A`` is bounded step by step. Let ``M`` be the longest time a
message has taken on the acknowledgement mesh so far, from the cycle it is
queued at its endpoint to the cycle it reaches the other endpoint.

1. The head of ``P`` stops waiting for space within 4 cycles of the first
   cycle after its decision in which its source has ``free >= p`` at the
   destination ``d``. That holds at the latest when the grant of a request
   made for ``P`` arrives, or, when no grant could cover ``P`` and no request
   was made, when the acknowledgements of the earlier packets of the source
   at ``d`` have arrived.
2. The request is sent at the first decision of the head, or, when a request
   of the source at ``d`` is already outstanding for an earlier head, within
   4 cycles of the arrival of that request's grant, and it reaches ``d``
   within ``M`` cycles.
3. At ``d`` the request is chosen after at most ``NODES - 1`` choices of its
   own class, with at most ``ceil(72 / w_c)`` refills of the quotas between
   two choices of its class, and each request chosen before it is granted
   within the time of step 4 before the next choice. A request of a class of
   weight 0 waits for every request of the classes of nonzero weight at
   ``d``.
4. Every chosen request, ``P``'s included, is granted no later than ``M + 4``
   cycles after the later of two events. The first is the arrival at their
   sources of the acknowledgements of the packets that held pages at ``d``
   when it was chosen, and of those sent to ``d`` before their source
   received a RECALL or an acknowledgement with the wanted flag from ``d``.
   The second is ``2 * NODES + M`` cycles after the choice, by which every
   RECALL of the choice has arrived.
5. The grant reaches the source within ``M`` cycles.

These steps bound ``A`` by the drain of the packets at ``d``, which the
sink, or discard after ``STALL_LIMIT`` cycles, bounds by the formula above,
by the number of nodes and by the load of the acknowledgement mesh. With a
stopped sink and ``STALL_LIMIT`` 0 they are not bounded.

Performance
-----------

=========================================  ================================================
Figure                                     Value
=========================================  ================================================
Zero-load latency, ``H`` hops              at most ``3*H + 8`` cycles (design ``3*H + 8``)
Saturation throughput, 8x8 build           at least 0.40 flit per cycle per node
Fairness at offered load 1.0, 8x8 build    every source within 15% of the mean
=========================================  ================================================

Latency is counted from the rising edge at which the first beat of a frame is
transferred at the ingress to the rising edge at which its first beat is
transferred at the egress, with the sink holding TREADY high and no other
traffic, for a packet whose cost fits in the free space of its source at its
destination. The standing share alone holds packets of up to 48 flits to
another port in the 4x4 build, and up to 8 flits in the 8x8 build and to the
own port. A larger packet adds the round trip of its request (see `Known
limitations`_).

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
   * - expected number (table 4) lost in both copies at a head decision
     - flow fenced at the destination, see `Words lost in both copies`_
     - ``ECC_UNCORRECTED``, then ``TX_DISCARDS`` per packet retired
     - ``FLOW_FENCED`` and ``EGRESS_DROP``, then ``FLOW_FENCED`` per later packet
   * - descriptor word (table 2 or 3) lost in both copies
     - packet retired without reading its pages, see `Words lost in both copies`_
     - ``ECC_UNCORRECTED`` and ``TX_DISCARDS``
     - ``ECC_DOUBLE``
   * - sink stalled for ``STALL_LIMIT`` cycles
     - port enters discard
     - ``STALL_EVENTS`` once, ``TX_DISCARDS`` per packet
     - ``STALL`` once, ``EGRESS_DROP`` per packet
   * - destination port disabled with packets in flight
     - packets discarded at the egress
     - ``TX_DISCARDS`` per packet
     - ``PORT_DISABLED`` per packet
   * - head behind the expected number of its flow, stale, or with the number of a waiting packet of its flow
     - never occurs except for a flow reset without the fence (see `Flow reset`_) or a fault, retired as described below
     - ``TX_DISCARDS``
     - ``PROTOCOL``
   * - unexpected message at either end
     - never occurs except for a flow reset without the fence (see `Flow reset`_), ignored as described under Acknowledgements and space messages
     - none
     - ``PROTOCOL``

A head whose sequence number is 2049 to 4095 ahead of the expected number of
its flow, modulo 4096, is behind it. It is retired at its decision with its
acknowledgement, in or out of discard, and its later flits are dropped as
they land. ``PROTOCOL`` is reported once with its detail, in place of
``EGRESS_DROP``, and the expected number does not change. A stale head and a
head whose number a packet of its flow already holds at the egress are
retired in the same way (see `Reorder store`_).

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
0      admission   next sequence number and sent       when a head of the flow is decided, and (count
                   count, per flow                     only) when an acknowledgement of the flow
                                                       arrives
1      admission   acknowledged count, per flow        as table 0
2      egress      declared length, source and class,  when the packet is taken from its ready queue
                   per descriptor
3      egress      writer progress, per descriptor     as table 2, once its first flit is stored
4      egress      expected number, per flow           when a head of the flow is decided
=====  ==========  ==================================  ================================================

The outstanding count of a flow is its sent count less its acknowledged
count. The space state of the admission unit and of the grant unit is not in
these tables.

An error is found when such a read takes the damaged copy from RAM, and it is
counted at that node: ``ECC_CORRECTED`` when a copy has a single-bit error and
``ECC_UNCORRECTED`` when a copy has a double-bit error, so a read can count one
of each. The event is ``ECC_SINGLE`` or ``ECC_DOUBLE`` with place 7 and the
table number in the detail. A read that is replaced by the value of a write to
the same word, made in the cycle of the read or in the next cycle, finds
nothing.

A read that finds an error writes the good value back into each damaged copy,
so one fault is counted once. Tables 0 and 1 are kept in one RAM per reader
(head and acknowledgement), each with its own two copies and the same writes,
table 4 in one RAM read at the head decision, and each RAM writes back its own
words. The write-back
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
Tables 0 and 1 are kept in one RAM per reader, and a good copy in the RAM of
the other reader is not consulted, so a word can be lost at one reader while
the other still holds it. Every read that takes a lost word from RAM
counts in ``ECC_UNCORRECTED`` and raises ``ECC_DOUBLE``, as any read with a
double-bit error does, until the word is written again or its flow is reset.
This includes the reads made for a flow that is already fenced, so a lost word
counts once at every read and not once per fault. Where the lost word belongs
to one flow, that flow is fenced at the unit that read it, and every other
flow keeps its delivery exactly as without the error. A fence stays until the
flow is reset by software (see `Flow reset`_). A fenced flow never delivers a
packet twice or out of order, every packet of it that is not delivered is
counted and reported, and every packet of it sends its acknowledgement, so
no space is lost.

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
   * - 0 or 1, read for an acknowledgement
     - flow fenced at the source, the flow part of the acknowledgement
       absorbed and its space part applied
     - ``FLOW_FENCED`` with the start bit
   * - 4, read for a head
     - flow (source, class) fenced at the destination, the head retired at
       its decision with its acknowledgement, and every packet of the flow
       waiting at the destination retired with its acknowledgement
     - ``TX_DISCARDS`` per packet, ``FLOW_FENCED`` with the start bit and
       ``EGRESS_DROP`` (``PORT_DISABLED`` at a disabled port) for the head,
       ``FLOW_FENCED`` for each waiting packet
   * - 2 or 3, read when the packet is taken from its ready queue
     - no flow fenced, the packet retired without reading its pages, its
       store space and descriptor freed and its acknowledgement sent (see
       below)
     - ``TX_DISCARDS``, ``ECC_DOUBLE``

A flow fenced at the source behaves as follows from the cycle after the read
that lost the word.

* Every later frame of the flow is dropped whole at admission. It takes no
  sequence number and no space, counts in ``RX_DROPS`` and raises
  ``FLOW_FENCED`` without the start bit. It still counts in ``RX_PACKETS``
  and ``RX_FLITS``, because the ingress counts a packet as it hands it to
  admission.
* A head of the flow that was waiting at admission is dropped in the same
  way. A request it sent stays outstanding, and its grant only raises the
  lease.
* Packets of the flow already sent are delivered as usual, because the egress
  state of the flow is intact.
* The flow part of every acknowledgement of the flow is absorbed. It changes
  no table and raises no ``PROTOCOL`` event. The space part is applied as
  usual, because the space state is not in the tables.

A flow fenced at the destination behaves as follows for every packet of the
flow from the decision that lost the word.

* Every head of the flow is retired at its decision with its
  acknowledgement, in or out of discard, whatever its number, and its later
  flits are dropped as they land.
* Every packet of the flow that waits at the destination when the fence
  starts is retired then with its acknowledgement, so its pages are not held
  for a number that can no longer become expected.
* The heads of the flow are not checked for sequence, so a fenced flow
  raises no ``PROTOCOL`` event at the egress.
* Each packet retired for the fence counts in ``TX_DISCARDS`` and raises
  ``FLOW_FENCED`` without the start bit, in place of ``EGRESS_DROP`` or
  ``PORT_DISABLED``, except the head whose decision started the fence. A
  start report that was not captured is therefore made good by the next
  packet of the flow, as at the source.

Packets of the flow appended before the fence started are delivered or
retired as without it. Every packet that the source sends is acknowledged, so
its space at the destination drains. The source counts outstanding packets
per flow and not per number, so it accepts the acknowledgements of a fenced
flow in any order. A fenced flow delivers, in sequence, only packets that were
sent before a fence at the source or appended before a fence at the
destination, so any gap in what it delivers is made of packets that were
counted and reported.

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
for an acknowledgement. The copies in the other reader's RAM are not
read in its place, so the flow is fenced even when they still hold the word.

The admission unit reports one fence start per cycle. When a head and an
acknowledgement each start a fence in one cycle, the start of the
head is reported in that cycle and the start of the acknowledgement in the
next cycle, ahead of every other event of the unit in that cycle. A start
found in that next cycle is then reported a cycle late in the same way. At
most one start waits, so when a head and an acknowledgement both start a
fence in the cycle in which a start waits, the start of the acknowledgement
is not reported. Its flow is named when its next frame is dropped.

A word of table 2 or 3 is read when the reader takes its packet from its
ready queue. If the word is lost in both copies, the packet is retired at
once, whatever the state of the port, and none of its flits reaches the
master port. The expected number of its flow moved past it when it was
appended, so its flow is not fenced and keeps its delivery. Every page of the
store that the packet holds is freed, its descriptor is freed, and its
acknowledgement is sent to its source with its class and cost, so its source
loses no space. Flits of the packet that have not landed yet are dropped as
they land. The packet counts in ``TX_DISCARDS``, and the ``ECC_DOUBLE`` event
of the read, with place 7 and the table number, is its only report. It raises
no ``EGRESS_DROP``, so that the report does not depend on which word was
lost, and the event therefore does not name the flow that has the gap. Other
packets, including later packets of the same flow, are delivered exactly as
without the error. The port is busy with the retired packet for at most one
cycle per page it holds, so a lost word can delay the packets behind it by up
to 72 cycles.

The pages of such a packet are found from a loss record that the egress
writes with the table words (the first and last page of every packet), and
its cost, source and class from the registers that every descriptor keeps
for its acknowledgement. The record is protected
by SECDED in one copy and is read only for this retirement. A single-bit
error in it is corrected and is not counted, and the outcome is the same as
without it. A double-bit error in the record word that the retirement needs
is not specified, because three copies of one descriptor are then damaged.

Flow reset
~~~~~~~~~~

A write of ``FLOW_RESET`` names a flow by source, destination and class. It
returns the admission words of the flow at the source and the expected
number of the flow at the destination to the values after reset (sequence
number 0, every count 0, expected number 0), toggles the epoch of the flow at
both ends, retires every packet of the flow that waits at the destination,
and clears both fences of the flow. Each
packet retired so sends its acknowledgement, counts in ``TX_DISCARDS`` and
raises ``EGRESS_DROP`` (``PORT_DISABLED`` at a disabled port). Such a packet
is retired through the ready queue of its class, so it frees its pages and
sends its acknowledgement when the reader reaches it, after the packets
appended before it have left. At a port whose sink has stopped with
``STALL_LIMIT`` 0 it keeps its pages until the sink runs again. The write takes effect at both
tiles in the same cycle, no later than 8 cycles after the end of its access
phase, and a damaged word of the flow is ignored from then on until it is
written again. A write that names a source or a destination not below
``NODES`` changes nothing. The space of the source at the destination
(``lease``, ``used`` and any request) is not changed, because the four classes
share it, and the space part of every acknowledgement is applied whatever the
state of its flow.

A write of ``FLOW_RESET`` naming ``(s, d, c)`` is refused while the settling
flag of ``d`` at source ``s`` is set and bit ``d`` of ``DRAINED`` of node ``s``
reads 0. The flag is set when a ``FLOW_RESET`` naming source ``s`` and
destination ``d`` takes effect, in any class, and is cleared when bit ``d`` of
``DRAINED`` of node ``s`` reads 1. ``rst_n`` clears every flag. A refused write
completes with ``pslverr``. It changes nothing at any tile or in the register,
raises no event and counts in no counter. A write that names a source or a
destination not below ``NODES`` is never refused. A reset of one class of a
pair therefore holds back a reset of any class of that pair until every packet
from ``s`` to ``d`` sent before it has been acknowledged, so no packet is sent
before two taken resets of its flow and decided after both. The procedure
below never meets a refusal, because bit ``d`` reads 1 when step 4 writes.

A write of ``FLOW_FENCE`` names a flow in the same way and fences it at its
source, with the outcome given above for a flow fenced at the source. It
raises no event, and every later frame of the flow is dropped at admission
and raises ``FLOW_FENCED`` without the start bit. Packets of the flow already
sent are not affected. The fence takes effect no later than 8 cycles after
the end of the access phase. A write to a flow that is already fenced changes
nothing, and a write that names a source or a destination not below
``NODES`` changes nothing.

Bit ``d`` of ``DRAINED`` of node ``n`` is 1 when ``used`` of source ``n`` at
destination ``d`` is 0, that is, when the acknowledgement of every packet that
``n`` has sent to ``d``, in any class, has reached the admission unit of
``n``. A packet counts as sent when its head enters the local router. Because
a packet is acknowledged when it is delivered or retired, every packet from
``n`` to ``d`` has then left the mesh and the store of ``d``, and at most 5 of
them are still in the output stage (see `Acknowledgements and space
messages`_). The bit does not depend on the admission words of the flows, so
it holds for a flow whose words are lost. It follows a send or an
acknowledgement within 8 cycles, and a read of ``DRAINED`` reflects every
``FLOW_FENCE`` write that completed before its setup phase, so no packet of a
flow fenced by such a write is sent after the value was taken. Once bit ``d``
has read 1 after a flow from ``n`` to ``d`` was fenced at its source, every
packet of that flow has been read from the store of ``d`` or retired there,
so a reset cannot change its outcome.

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
other three classes from ``s`` to ``d`` pause from step 1 to step 5. The first
packet of the flow after the reset takes sequence number 0, including a frame
of class ``c`` that was accepted at port ``s`` before step 2 and reaches
admission after the reset has taken effect. Every packet of the flow sent
before the reset has been delivered or retired by step 3, so none waits at
the destination when the reset arrives.

A reset issued before bit ``d`` has read 1 after step 2, or without the
fence of step 2, is taken only when the settling flag of ``(s, d)`` is clear,
that is, when no reset of the pair has been taken since bit ``d`` last read 1.
Packets of the flow sent before such a reset and decided after it are retired
at their decision as stale (``PROTOCOL``), so none of them waits or holds
pages past its decision. Their acknowledgements may find nothing outstanding
at the source, or count for a packet sent after the reset, which changes only
the routing mode of later packets. The outcome of the reset flow is otherwise
free, no frame of its source waits at admission for any state the reset left,
and other flows are not affected. A further reset of the pair is refused until
bit ``d`` has read 1, and a source that keeps sending to ``d`` in any class can
keep it at 0, so software that needs the reset uses the procedure.

Stall and discard
~~~~~~~~~~~~~~~~~

An egress port enters discard when TVALID has been high and TREADY low for
``STALL_LIMIT`` consecutive cycles. A ``STALL_LIMIT`` of zero disables the
rule. Entry counts one stall event.

On entry the packet whose beat is presented, or whose frame has started on the
master port, is interrupted. A presented beat stays valid until it is
transferred, as the stream rules require, but the packet is retired at once
(its store space and descriptor freed and its later flits dropped as they
land). Every packet in the four ready queues is retired too, including one
appended in the cycle of entry, and so is every packet that the reader has
taken and whose beats wait behind the store. While the port is in discard,
every head decided with the expected number of its flow is retired at its
decision, whether it landed before or after entry, the expected number
advances, and its later flits are dropped as they land.

A head ahead of the expected number of its flow is taken into its pages and
waits whether or not the port is in discard, because the pages are its
source's own space. When it becomes expected, the state of the port in the
cycle it is promoted decides its outcome. In discard it is retired, even if
its flits are still landing, and outside discard it is appended for delivery.
A packet waiting at entry is therefore not retired at entry, and neither is
one that starts to wait during discard.

Every packet sends exactly one acknowledgement.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Packet
     - Outcome
     - Acknowledgement
   * - in a ready queue at entry, interrupted, or taken by the reader with
       beats behind the store
     - retired at entry
     - at entry, or earlier when its last flit was read from the store
   * - expected at its decision while the port is in discard
     - retired at its decision
     - at the decision
   * - waiting, promoted while the port is in discard
     - retired at its promotion
     - at the promotion
   * - waiting, promoted outside discard
     - appended, then delivered (or retired if its error tail arrived before
       its output started)
     - at delivery or retirement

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
there, the four ready queues are empty and no packet is being read from the
store. Packets that are still landing, whether retired or waiting, neither
hold the port in discard nor end it. A head decided or a packet promoted from
the cycle after exit sees the port out of discard, and a packet decided or
promoted in discard keeps its outcome.

While ``PORT_ENABLE`` bit ``n`` is low, egress ``n`` is in discard in the
same way, without stall events, and it leaves discard by the rule above once
the bit is set again.

For the reference model, the outcome of a packet that has not started on the
master port when the port enters discard is fixed when it becomes expected:
at the decision of its head with the expected number of its flow, or, for a
waiting packet, at its promotion. A packet in a ready queue at entry, or
expected at its decision or promotion while the port is in discard, is
retired. Any other packet is handled as outside discard, so it is delivered,
or dropped if its error tail arrived before its output started. Packets of a
flow become expected in sequence order, so within one flow the packets
retired in one discard period are consecutive. A packet that counts as
retired never appears at the master port, except the interrupted packet,
whose frame is ended as described above.

Reset and configuration
-----------------------

The fabric has one clock and one synchronous active-low reset, ``rst_n``,
which resets the whole fabric. ``rst_n`` must be low for at least one rising
edge. Reset empties every buffer, queue and store, returns every credit
counter to 16, sets every sequence number and expected number to 0, returns
every lease to its pool, so that every source holds its standing share with
nothing used at every destination, clears the requests, the outstanding
counts, the waiting packets and the recall flags, sets the cycle counters
``now`` to 0, fills the class 0 token buckets and returns every register to
its reset value. Counters,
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
                                                                              ``[17:16]`` class, every write that is not refused
                                                                              resets that flow (see `Flow reset`_)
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

``FLOW_RESET`` and ``FLOW_FENCE`` read back the value last written, and a
refused write leaves ``FLOW_RESET`` unchanged. Every write to either, whatever
its strobes, acts on the flow that the register names after the write, and the
guard of a ``FLOW_RESET`` write checks that flow (see `Flow reset`_). After reset every bit of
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
15    ``PROTOCOL``            head retired as behind or stale at   as kind 11 for a head, see below for
                              the egress, or unexpected message    a message
                              at either end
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
table number (see `State tables`_). In the egress details of a packet, bits
``[3:0]`` are not specified, and a ``STALL`` event with no interrupted packet
has source and class zero. A ``PROTOCOL`` event for a message, at either end,
carries its origin node in ``[15:8]``, its class in ``[7:4]``, in ``[3]``
whether the flow part of an acknowledgement was unexpected, in ``[2]`` whether
its pages were unexpected (the space part of an acknowledgement, or a GRANT,
REQUEST or RETURN) and the low two bits of its kind in ``[1:0]``. Other
unused detail bits are zero.

``EGRESS_DROP`` is raised for every packet retired without delivery at an
enabled port, whether it ended with an error tail or was discarded.
``PORT_DISABLED`` takes its place at a disabled port. Three retirements are
reported otherwise: a packet retired for a flow fenced at the destination
raises ``FLOW_FENCED`` without the start bit, a packet retired because a
descriptor word was lost raises only the ``ECC_DOUBLE`` event of that read
(see `Words lost in both copies`_), and a head retired as behind or stale
raises ``PROTOCOL``.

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
12     ``ADMIT_WAITS``         packets that waited at admission for space
13     ``SPACE_REQUESTS``      requests sent
14     ``ORDERED_SENT``        packets sent ordered
15     ``OPEN_SENT``           packets sent open
=====  ======================  ============================================================

At every node the frames dropped at admission for a fenced flow are
``RX_PACKETS`` less the sum of counters 14 and 15, and they are also counted
in ``RX_DROPS``. Once traffic has drained, the sum over all nodes of counters
14 and 15 equals the sum of ``TX_PACKETS`` and ``TX_DISCARDS``. The mode of a
packet, whether it waits and the requests sent depend on acknowledgement
timing, so of counters 12 to 15 only the sum of 14 and 15 follows from what is
seen at the ports. A counter reflects an
event within 16 cycles of it, and every counter is exact after the fabric has
been idle for 64 cycles. A read returns the value of one cycle of its access,
so it includes every event 16 or more cycles before its setup phase.

APB behaviour
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - read of any register below 0x1000, or write of a writable one other
       than ``FLOW_RESET``
     - no wait states
   * - write of ``FLOW_RESET`` naming a source and a destination below
       ``NODES``
     - no wait states while its source is not pending, otherwise up to 16
       wait states, then taken, or refused as below
   * - read of a counter or of ``DRAINED`` of an existing node
     - up to 16 wait states, then the value
   * - write to ``ID``, ``ERR_LOG1``, ``VERSION``, a counter or ``DRAINED``
     - ``pslverr``, no wait states, no effect
   * - any address not in the map, including counters and ``DRAINED`` of nodes not below ``NODES`` and unaligned addresses
     - ``pslverr``, no wait states, no effect, ``prdata`` zero
   * - write of ``FLOW_RESET`` while the settling flag of its pair is set and
       the pair has not drained
     - ``pslverr``, no effect

A source is pending from a taken ``FLOW_RESET`` that names it until the
register block has read its tile and found no settling flag set. It reads
every pending source in turn while no register access waits for a tile, so a
source is no longer pending within 4 * ``NODES`` + 4 cycles after its last
flag cleared, plus the cycles in that time spent on register reads of counters
or ``DRAINED``, on guarded ``FLOW_RESET`` writes, and 5 cycles after each taken
``FLOW_RESET``. A taken write takes effect at both tiles in the same cycle, no
later than 8 cycles after the end of its access phase, whatever its wait
states.

``prdata`` is valid in the access phase in which ``pready`` is high and is zero
for writes. ``pready`` is low during reset.

Simultaneous events
-------------------

Where requests meet on one resource, the outcome is as follows.

==========================================================  ==============================================================
Requests                                                    Outcome
==========================================================  ==============================================================
packets of one flow                                         delivered in sequence
packets of different flows at one egress                    order free, within the progress bound
packets of one source to different destinations             order free
several sources sending to one port in several classes      reader tiers decide, order free
requests of several sources pending at one destination      weighted round robin over classes in pages, then round robin
                                                            over sources
a head decision and a promotion at one egress in one cycle  both made when of different flows, order in a ready queue free,
                                                            and a promotion of the flow of the head waits one cycle
waiting packets of several flows due for promotion          order free, each within 128 cycles of its predecessor
decision and an ACK, GRANT or RECALL of its destination     both act, the decision first and the message seeing its
                                                            change
acknowledgement and a GRANT or RECALL ready at one egress   one message per cycle, round robin
return and request of one decision                          return sent first
stall entry while the held packet has an error tail         retired by discard, closing beat rules apply
error tail and the start of output in one cycle             free, as for any error-tailed packet
port disabled while a frame to it is in flight              free per packet, consecutive within a flow
discard entry and an append in the same cycle               retired with the ready queues
discard exit and a decision or promotion in the same cycle  free, consecutive within a flow
register write while a frame starts                         either value within 8 cycles of the write
error report and ``IRQ_STATUS`` clear of the same kind      bit stays set
error report and a write of ``ERR_LOG0``                    the new report is captured
reports from several tiles in one cycle                     lowest node captured, each counted in ``ERR_LOG1``
counter increment and ``clear_counters``                    increment may be lost, free
counter increment and a read of that counter                value before or after the increment, free
``FLOW_RESET`` before the flow has drained                  refused while the pair settles from an earlier reset,
                                                            otherwise packets sent before it retired as stale at their
                                                            decision, outcome of the flow otherwise free
``FLOW_RESET`` write and bit ``d`` of ``DRAINED`` becoming  taken or refused, free
1 during its access
``FLOW_RESET`` write straight after a taken one of the      the later write sees the flag set by the earlier one
same pair
head sent and a ``FLOW_RESET`` of its flow in one cycle     head keeps the number and epoch from before the reset, and is
                                                            retired as stale at the destination
head decided and a ``FLOW_RESET`` of its flow in one cycle  head checked against the epoch and expected number from
                                                            before the reset, appended if expected, otherwise retired
lost word at an acknowledgement and a head of its flow      head sent as usual, the fence holds from the next cycle
error reports of several kinds at one node in one cycle     each kind set and counted in ``ERR_LOG1``, lowest kind captured
state table write-back and a write of the same word         write kept, write-back dropped
==========================================================  ==============================================================

Known limitations
-----------------

* A packet larger than the free space of its source at its destination waits
  at admission for a request round trip, from its REQUEST to the GRANT,
  unless a request made after an earlier send has already raised the lease.
  The standing share is 2 pages in the 8x8 build, so there every packet of
  more than 8 flits to a destination at which its source holds no lease waits
  so, which raises its zero-load latency and lowers the saturation throughput
  of the 8x8 build. In the 4x4 build the share covers packets of up to 48
  flits.
* A stream to one destination starts from the standing share and doubles its
  holding at each request (see `Destination space`_). A stream whose
  acknowledgement round trip needs more than the share therefore waits at
  admission in its first few request round trips, until it holds that space.
* A hot spot of 288-flit packets is limited by the pool. Such a packet needs
  60 pages beyond the standing share in the 4x4 build and 70 in the 8x8
  build, so the pool of 74 or 128 pages holds the lease of one of them at a
  time, and the port carries them one at a time with an acknowledgement, a
  return and a grant between them.
* A packet waiting at admission for space holds TREADY of its source port
  low, so later frames from that port to other destinations wait behind it.
  A head from a port ``s`` to a stopped port ``d`` that does not fit in the
  free space of ``s`` at ``d`` therefore holds every later frame of port
  ``s`` until the stall limit puts ``d`` into discard. With ``STALL_LIMIT`` 0
  it waits for ever once the pool of ``d`` is held by packets in the store
  of ``d``, even when ``s`` has never sent to ``d`` before, because those
  packets are never acknowledged. Every head above the standing share is
  then such a head. Traffic from ports whose heads to ``d`` fit, and between
  ports that send nothing to ``d``, is not affected.
* Age levels count 16-cycle epochs and saturate at 2047 (32,752 cycles), and
  the 12-bit birth epoch wraps every 65,536 cycles. Heads that have waited
  32,752 cycles or more tie at level 2047 and are served by round robin,
  whatever the share of their class, so oldest-first order holds only for
  waits below 32,752 cycles. Such waits arise mostly at admission, where a
  source waits for space. A hot spot of 288-flit packets from 63 sources in
  one class makes each source wait at least 63 * 288 = 18,144 cycles for its
  next grant, and the same hot spot in every class at least 72,576 cycles
  with the reset weights. A head held at admission until 3,968 epochs (63,488
  cycles) after its birth enters its first router at level 0, and one held
  longer at the level of its wrapped birth. A packet that reached 2047 at a VC
  front keeps it at later routers, every flit of it, and a flit that arrives
  at 2047 keeps it however long it waits in its VC. A flit that arrives below
  2047 misreads when it first comes to two places behind its VC front at an
  age of 3,968 epochs or more, or 5,120 epochs or more when it arrived at 1024
  or more (Classes and arbitration). The shortest such wait is 2,945 epoch
  steps (just over 47,104 cycles), for a flit that arrived at level 1023. In
  an escape VC a flit waits behind any earlier packets as well as behind the
  body of one, so a long queue in an escape VC can give such a wait. It then
  reads 0 for at most 128 epochs, or a level from its wrapped birth, and
  afterwards ranks as if it had waited ``d - 4096`` epochs. Such waits are
  bounded only by conditions 2 and 3 of the progress bound.
* ``ERR_LOG1`` counts reports, not events, and can be lower than the sum of
  the error counters.
* A ``FLOW_RESET`` of a pair whose settling flag is set is refused for as
  long as bit ``d`` of ``DRAINED`` of the source reads 0. A source that keeps
  sending to ``d`` in any class can hold the bit at 0 indefinitely, so a
  second reset without the fence can be refused for as long as that traffic
  lasts. The procedure of `Flow reset`_ stops that traffic first.
* The epoch bits of the flows are held in flops without a code. An upset in
  one makes every later packet of its flow stale at the destination, retired
  with ``PROTOCOL``, until ``rst_n``, because a ``FLOW_RESET`` toggles both
  ends and keeps them apart.
* A header lost in both copies at the landing buffer is used as read. A wrong
  epoch or number there retires the packet as stale or behind, or lets it
  wait, and the later packets of its flow then wait for the lost number until
  a ``FLOW_RESET`` of the flow.
