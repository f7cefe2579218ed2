Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
recomputed its budgets, and every fault they could show is listed below with
its failing case. Rows DR-1 to DR-11 come from the first review. Rows R2-1 to
R2-5 come from a second review of the corrected plan. Every fix is part of the
design described in the interface specification and the design description.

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
     - egress ``predecessor_meets_reserved`` (offsets -1, 0 and +1 required)
       and ``release_beside_decision``, and the cycle-level model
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
     - top-level ``latency`` in the 4x4 build (3H + 6 at every distance);
       the 8x8 run (``make test8``) has not been run
   * - DR-7
     - With one class in use, two atomic VCs of 8 flits per port cannot hold
       enough packets for 0.8 flit per cycle on a central link, and the
       estimate saturates at 0.34 to 0.39.
     - critical
     - VCs of 16 flits and escape VCs reused as soon as the previous tail is
       sent. The measurement setup is fixed in the specification before any
       measurement. If the target is still missed, a head may enter a
       non-empty adaptive VC that can hold the whole packet.
     - top-level ``saturation8`` in the 8x8 build (``make test8``), not run
       yet
   * - DR-8
     - A source streaming to one destination waits for every acknowledgement
       of delivery, and ordered packets on one atomic escape VC idle five
       cycles after every tail, so 64-byte frames run at 29% of port rate.
     - major
     - Escape VCs are not atomic, and the sequenced acknowledgement is sent
       when a packet is appended to the ready queue.
     - router ``escape_stream`` (no gap between packets on one escape VC)
       and top-level ``stream``, which measured 0.971 flit per cycle with
       2-flit frames and 0.869 with 20-flit frames, short of the 0.90 it
       checks (listed as a known issue)
   * - DR-9
     - Two allocator iterations with tiers, correction plus crossbar, and the
       admission read-modify-write each exceed the 2.5 ns cycle.
     - critical
     - Lookahead routing, tier inputs registered a cycle ahead, one iteration
       in each of stages 1 and 2, payload correction at the next write, and
       outstanding counts kept as up/down counters with forwarding.
     - ``make synth BLOCK=router`` (+61 ps at the slow corner before
       placement, worst path of each stage in the synthesis results) and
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
     - ``make synth`` of the router (177,843 cells, 35 macros) and egress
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
