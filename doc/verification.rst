Verification plan
=================

Pherkad-NoC is verified by testbenches for the primitives and the hardest
units and by a top-level testbench for both builds, all checked against one
transaction-level reference model. This document describes the benches, the
checks and the runs. Results of the 4x4 benches, coverage, proofs and mutants
are given in their sections and in the README, and those of the 8x8
top-level bench in its own section. A figure in this plan was measured on the
RTL before held destination space unless it is said to be measured on the
held-space RTL.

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
       flags, read-during-write behaviour of the RAMs, and the write-back of
       the protected RAM: one count per fault over many reads, a write-back
       meeting writes of its own word and of others, and a second fault while
       one is pending
   * - ``router``
     - ``phk_router``, one node of a mesh, with link drivers and credit models
       on all five ports
     - flits neither lost, duplicated nor interleaved within a VC, routes
       minimal and legal for the mode, atomic adaptive VCs, escape reuse,
       allocation tiers, SECDED repair and poison, two error kinds reported
       in one cycle (``ecc_two_kinds``), credit conservation
   * - ``egress``
     - ``phk_egress`` driven through its link with a model of the local router
       and of the sources' space
     - in-sequence delivery per flow, decisions of expected, ahead and behind
       heads, stale heads and heads whose number a packet of their flow
       already holds, promotion of waiting packets, store rate, bypass, class
       tiers,
       stall and discard rules, acknowledgements with the wanted flag, and
       GRANT and RECALL beside the acknowledgements at the message port
   * - ``admit``
     - ``phk_admit`` with an ingress driver and a modelled egress that
       acknowledges, grants and recalls
     - routing modes, sequence numbers and flow epochs, outstanding counts,
       space held per destination, requests, returns and waits, and
       unexpected messages
       reported as ``PROTOCOL`` without changing any flow or any space
   * - ``grant``
     - ``phk_egress_grant`` with modelled sources
     - pool and leases, one chosen request at a time, weighted round robin
       over classes and round robin over sources, RECALL to every other
       source holding lease while the chosen request does not fit, the
       wanted flag, and unexpected REQUEST and RETURN messages
   * - ``ack``
     - a mesh of ``phk_ack_router`` instances
     - every message of the five kinds delivered once to its destination on
       its XY path, with registered ready and round robin per output
   * - ``ingress``
     - ``phk_ingress`` with an AXI4-Stream driver and an inject monitor
     - head and body checks, every error kind of a beat (``two_checks``),
       drop or error tail within the declared length, gap limit, flit
       building, birth stamp
   * - ``csr``
     - ``phk_csr`` with modelled tiles
     - register map, reset values, strobes, PSLVERR cases, PREADY on counter
       reads, error log capture with the lowest node, interrupt, and the
       reset guard with its refusals, wait states and polling
   * - ``top``, ``top8``
     - ``phk_fabric``, built as 4x4 (``top``) and as 8x8 (``top8``)
     - every rule of the interface specification seen at the ports and
       registers, and the performance targets
   * - ``formal``
     - ``phk_router`` with one class, two VCs and two-flit buffers
     - no flit lost, duplicated or interleaved within a VC, by SymbiYosys
   * - ``formal_sva``
     - the formal environment of the router in simulation
     - the properties of the proofs under random legal stimulus

Tests by bench
~~~~~~~~~~~~~~

Each bench runs the tests below, in the order of its test list. A name ending
in ``_seedN`` is the same test with another seed, and a name ending in
``_mesh8`` runs the unit at 8x8 sizes.

.. list-table::
   :header-rows: 1
   :widths: 12 8 80

   * - Bench
     - Tests
     - Names
   * - ``prim``
     - 20
     - ``secded_seed1``, ``secded_seed2``, ``dual_select_seed1``,
       ``dual_select_seed2``, ``rr_arb_seed1``, ``rr_arb_seed2``,
       ``age_arb_seed1``, ``age_arb_seed2``, ``fifo_seed1``,
       ``fifo_seed2``, ``skid_seed1``, ``skid_seed2``,
       ``fifo_reset_edge``, ``skid_reset_edge``, ``ram_seed1``,
       ``ram_seed2``, ``ram_ecc_seed1``, ``ram_ecc_seed2``,
       ``ram_ecc_scrub_seed1``, ``ram_ecc_scrub_seed2``
   * - ``router``
     - 54
     - ``random_seed1``, ``random_seed2``, ``random_seed3``,
       ``random_xy_seed1``, ``random_xy_seed2``, ``ordered_seed1``,
       ``tier_c0``, ``tier_wrr``, ``tier_age``, ``adaptive_credit``,
       ``escape_stream``, ``latency``, ``reset_edge_seed1``,
       ``reset_edge_seed2``, ``ecc_single``, ``ecc_double_payload``,
       ``ecc_poisoned_payload_seed1``, ``ecc_poisoned_payload_seed2``,
       ``ecc_double_header``, ``ecc_mix_seed1``, ``ecc_mix_seed2``,
       ``random_heavy_seed1``, ``random_heavy_seed2``, ``tier_c0_light``,
       ``escape_stream_deep``, ``side_refill_offsets``,
       ``side_refill_overlap``, ``side_ram_same_address``,
       ``tier_age_arrival``, ``ecc_side_ram``, ``tier_c0_cross``,
       ``switch_match``, ``tier_wrr_local``, ``ecc_buffer_seed1``,
       ``ecc_buffer_seed2``, ``ecc_single_b``, ``ecc_burst``,
       ``local_follow``, ``tier_age_long_wait``, ``tier_age_hot_spot``,
       ``ecc_two_kinds_seed1``, ``ecc_two_kinds_seed2``,
       ``tier_age_top_hold``, ``tier_age_top_body``,
       ``tier_age_top_escape``, ``tier_age_top_next``,
       ``tier_age_escape_place``, ``tier_age_escape_limit``,
       ``tier_age_escape_limit_high``, ``tier_age_top_edge``,
       ``tier_age_escape_boundary``, ``tier_age_escape_boundary_high``,
       ``tier_age_future``, ``escape_clamp``
   * - ``egress``
     - 126
     - ``random_seed1``, ``random_seed2``, ``random_seed3``, ``random_seed4``,
       ``random_seed5``, ``random_mesh8_seed6``, ``error_tail_seed7``,
       ``error_tail_seed8``, ``ecc_seed9``, ``sink_stops_seed10``,
       ``sink_stops_seed11``, ``latency``, ``line_rate``,
       ``line_rate_one_vc``, ``line_rate_one_vc_short``,
       ``line_rate_discard``, ``line_rate_hot``, ``line_rate_hot_discard``,
       ``large_head``, ``acks``, ``acks_mesh8``, ``successor_timing``,
       ``successor_timing_mesh8``, ``full_store``, ``full_store_mesh8``,
       ``dropped_waiting``, ``stall_only_sink``, ``promote_then_output``,
       ``promote_then_output_mesh8``, ``acks_beside_decision``,
       ``acks_beside_decision_mesh8``, ``behind_head``, ``behind_head_mesh8``,
       ``wait_at_discard``, ``wait_at_discard_mesh8``,
       ``wait_at_discard_retired``, ``wait_in_discard``,
       ``wait_in_discard_mesh8``, ``wait_in_discard_retired``,
       ``wait_in_discard_retired_mesh8``, ``wait_at_exit``,
       ``late_error_tail``, ``late_error_tail_mesh8``, ``out_of_order``,
       ``out_of_order_mesh8``, ``promote_chain``, ``promote_chain_mesh8``,
       ``flow_reset_waiting``, ``flow_reset_waiting_mesh8``,
       ``discard_queues``, ``discard_queues_mesh8``, ``ack_grant_share``,
       ``ack_grant_share_mesh8``, ``wanted_other``, ``wanted_other_mesh8``,
       ``stall_held_not_last``, ``stall_held_last``, ``disable``,
       ``one_flit_disable``, ``one_flit_disable_mesh8``, ``one_flit_stall``,
       ``one_flit_stall_mesh8``, ``reset_mid_traffic``,
       ``reset_mid_traffic_mesh8``, ``reset_one_edge``,
       ``reset_one_edge_mesh8``, ``landing_upsets_seed12``,
       ``store_upsets_seed13``, ``ecc_double``, ``ecc_double_mesh8``,
       ``class_shares_reset``, ``class_shares_weighted``,
       ``class_shares_mesh8``, ``class0_profile``, ``class0_profile_reset``,
       ``class_weight_zero``, ``large_head_class0_priority``,
       ``class_shares_burst``, ``class_weights_slow_sink``,
       ``class_weights_slow_sink_mesh8``, ``class_line_rate``,
       ``class_line_rate_mesh8``, ``fence``, ``fence_mesh8``,
       ``fence_slow_sink``, ``fence_cases``, ``fence_cases_mesh8``,
       ``fence_waiting``, ``fence_waiting_mesh8``,
       ``fence_stall``, ``unfenced_reset``, ``unfenced_reset_mesh8``,
       ``lost_static_inorder``, ``lost_static_slot``,
       ``lost_progress_inorder``, ``lost_progress_slot``,
       ``lost_static_slot_mesh8``, ``lost_progress_inorder_mesh8``,
       ``lost_landing_progress``, ``lost_landing_static``,
       ``lost_landing_progress_stall``, ``lost_landing_static_stall``,
       ``lost_landing_progress_disabled``, ``lost_landing_progress_mesh8``,
       ``lost_landing_progress_slot``, ``lost_landing_static_slot_stall``,
       ``lost_landing_progress_slot_mesh8``,
       ``lost_landing_progress_error_flag``,
       ``lost_landing_progress_error_flag_slot``, ``lost_static_record``,
       ``lost_progress_record``, ``lost_progress_record_slot``,
       ``follower_latency``, ``follower_latency_mesh8``,
       ``duplicate_number_control``, ``duplicate_number_control_mesh8``,
       ``duplicate_number``, ``duplicate_number_mesh8``, ``stale_head``,
       ``stale_head_mesh8``, ``stale_beside_promotion``,
       ``stale_beside_promotion_mesh8``, ``reset_at_decision``,
       ``reset_at_decision_mesh8``, ``reset_before_decision``,
       ``reset_before_decision_mesh8``
   * - ``admit``
     - 68
     - ``random_seed1``, ``random_seed2``, ``random_seed3``,
       ``slow_acks_seed1``, ``one_flow_seed1``, ``two_destinations_seed1``,
       ``two_destinations_seed2``, ``credit_stall_seed1``,
       ``long_packets_seed1``, ``reset_mid_seed1``, ``illegal_acks_seed1``,
       ``illegal_acks_seed2``, ``busy_flows_seed1``, ``busy_flows_seed2``,
       ``wanted_acks_seed1``, ``own_port_seed1``, ``grant_wait``,
       ``share_before_grant``, ``keep_while_asking``, ``no_idle_return``,
       ``wanted_return``, ``unexpected_ack``, ``unexpected_grant``,
       ``lone_source``, ``ecc_tables_seed1``, ``ecc_tables_seed2``,
       ``fence_seed1``, ``fence_seed2``, ``fence_pair_seed1``,
       ``fence_pair_seed2``, ``drain_seed1``, ``drain_seed2``, ``reset_edge``,
       ``pending_lost``, ``reset_unfenced_seed1``, ``reset_unfenced_seed2``,
       ``reset_unfenced_seed3``, ``reset_unfenced_seed4``,
       ``fair_grow_seed1``, ``fair_grow_far_seed1``, ``fair_shrink_seed1``,
       ``fair_shrink_seed2``, ``reset_one_edge_seed1``, ``two_requests``,
       ``recall_while_waiting``, ``need_after_return``, ``recall_return``,
       ``held_limit``, ``mode_only``, ``give_with_head``, ``ack_meets_ask``,
       ``unexpected_window_seed1``, ``unexpected_window_seed2``,
       ``one_flow_rate``, ``one_flow_pairs``, ``follower``, ``own_port_rate``,
       ``request_ahead``, ``cover_check``, ``grant_then_recall``,
       ``recall_edge``, ``lease_ceiling``, ``own_cover``, ``late_recall``,
       ``far_flow_rate``, ``epoch``, ``epoch_seed2``, ``sequence_wrap``
   * - ``grant``
     - 19
     - ``random_seed1``, ``random_seed2``, ``random_seed3``,
       ``shares_seed1``, ``shares_seed2``, ``hold_seed1``,
       ``wanted_seed1``, ``unexpected_seed1``, ``weight_zero_seed1``,
       ``weight_zero_seed2``, ``reset_seed1``, ``reset_seed2``,
       ``recall_idle_seed1``, ``recall_fit_seed1``,
       ``recall_chosen_seed1``, ``recall_once_seed1``,
       ``quota_zero_seed1``, ``wanted_chosen_seed1``,
       ``wanted_recalls_seed1``
   * - ``ack``
     - 13
     - ``random_seed1``, ``random_seed2``, ``backpressure_seed1``,
       ``backpressure_seed2``, ``saturate_seed1``, ``hotspot_seed1``,
       ``any_kind_seed1``, ``any_kind_seed2``, ``own_node_seed1``,
       ``saturate_egress_seed1``, ``saturate_admit_seed1``,
       ``saturate_mixed_seed1``, ``saturate_mixed_seed2``
   * - ``ingress``
     - 9
     - ``good_seed1``, ``good_seed2``, ``errors_seed1``,
       ``errors_seed2``, ``errors_seed3``, ``reset_seed1``,
       ``reset_seed2``, ``two_checks_seed1``, ``two_checks_seed2``
   * - ``csr``
     - 8
     - ``directed``, ``random_seed1``, ``random_seed2``, ``reset_seed1``,
       ``reset_seed2``, ``guard``, ``guard_random_seed1``,
       ``guard_random_seed2``
   * - ``formal_sva``
     - 15
     - ``random_seed1``, ``random_seed2``, ``random_seed3``,
       ``xy_only_seed4``, ``heavy_seed5``, ``single_flit_seed6``,
       ``reset_seed7``, ``random_seed8``, ``xy_only_seed9``,
       ``heavy_seed10``, ``short_drain_seed11``, ``short_drain_seed12``,
       ``drains_seed13``, ``drains_heavy_seed14``,
       ``drains_single_flit_seed15``
   * - ``top``
     - 138
     - ``smoke``, ``apb``, ``random_seed1``, ``random_seed2``,
       ``random_seed3``, ``hotspot_seed1``, ``hotspot_seed2``, ``stream``,
       ``reset``, ``reset_single_edge``, ``reset_edge_read``, ``malformed``,
       ``malformed_random_seed1``, ``malformed_random_seed2``,
       ``malformed_load_method``, ``disable``, ``dead_sink``, ``latency``,
       ``truncated_wormhole``, ``hotspot_class0``, ``double_bit_head``,
       ``store_full_escape``, ``disable_in_flight``, ``trickle_sink``,
       ``two_ackers``, ``random_long_seed1``, ``random_long_seed2``,
       ``random_long_faults_seed1``, ``random_long_faults_seed2``,
       ``ecc_egress``, ``dead_flows``, ``reset_config``, ``hotspot_far``,
       ``state_ecc``, ``ordered_overtake_discard``, ``ordered_overtake_slot``,
       ``bound_hotspot``, ``bound_hotspot_mixed``, ``bound_hotspot_long``,
       ``state_scrub``, ``state_two_kinds``, ``state_lost_sent_head``,
       ``state_lost_sent_ack``, ``state_lost_acked_head``,
       ``state_lost_acked_ack``, ``state_lost_static``,
       ``state_lost_progress``, ``state_lost_select``, ``state_lost_check``,
       ``bound_weighted``, ``bound_weighted_held``, ``bound_weighted_class3``,
       ``state_drain_sent``, ``state_drain_acked``, ``state_drain_expected``,
       ``state_drain_held``, ``state_fenced_report``,
       ``state_writeback_lost``, ``state_drain_ingress``,
       ``state_drain_unacked``, ``state_lost_sent_head_procedure``,
       ``state_lost_sent_ack_procedure``, ``state_lost_acked_head_procedure``,
       ``state_lost_acked_ack_procedure``, ``state_lost_select_procedure``,
       ``state_lost_check_procedure``, ``drain_deep``, ``drain_deep_relaxed``,
       ``drain_deep_output_stage``, ``random_modes_seed1``,
       ``random_modes_seed2``, ``random_modes_faults_seed1``, ``fair_off``,
       ``fair_saturate_alone``, ``fair_below_share``,
       ``flow_reset_unfenced_seed1``, ``flow_reset_unfenced_seed2``,
       ``flow_reset_unfenced_seed3``, ``flow_reset_unfenced_seed4``,
       ``reset_one_edge``, ``fair_change_grow``, ``fair_change_grow_period``,
       ``fair_change_shrink``, ``fair_change_period``, ``disable_count``,
       ``lone_source_seed1``, ``lone_source_seed2``, ``stopped_sink_row``,
       ``latency_ordered``, ``escape_stall_open``,
       ``escape_stall_open_spaced``, ``lone_source_classes_seed1``,
       ``lone_source_classes_seed2``, ``stopped_sink_unlimited_seed1``,
       ``stopped_sink_unlimited_seed2``, ``stopped_sink_unlimited_seed3``,
       ``stopped_sink_unlimited_seed4``, ``space_requests_seed1``,
       ``space_requests_seed2``, ``space_drained``,
       ``space_stopped_source_seed1``, ``space_stopped_source_seed2``,
       ``space_hotspot``, ``space_hotspot_corner``, ``space_weights``,
       ``stream_short``, ``lone_source_long_seed1``,
       ``lone_source_long_seed2``, ``grant_beside_acks_seed1``,
       ``grant_beside_acks_seed2``, ``stopped_sink_pool``,
       ``reset_at_drained_seed1``, ``reset_at_drained_seed2``,
       ``recall_pool``, ``hot_spot_short_seed1``, ``hot_spot_short_seed2``,
       ``hot_spot_long``, ``crossed_leases``, ``reset_in_recall``,
       ``stopped_sink_stream``, ``unfenced_stopped_sink_seed1``,
       ``unfenced_stopped_sink_seed2``, ``unfenced_stopped_sink_seed3``,
       ``unfenced_stopped_sink_seed4``, ``unfenced_stopped_sink_seed5``,
       ``unfenced_stopped_sink_seed6``, ``unfenced_stopped_sink_seed7``,
       ``unfenced_stopped_sink_seed8``, ``unfenced_load_seed1``,
       ``unfenced_load_seed2``, ``unfenced_load_seed3``,
       ``unfenced_load_seed4``, ``unfenced_load_seed5``,
       ``unfenced_load_seed6``, ``unfenced_stale``,
       ``flow_reset_guard_seed1``, ``flow_reset_guard_seed2``,
       ``flow_reset_guard_seed3``
   * - ``top8``
     - 26
     - ``smoke8``, ``fault_path8``, ``latency8``, ``throughput8``,
       ``fairness8``, ``hotspot_far8``, ``malformed_load8_part1``,
       ``malformed_load8_part2``, ``malformed_load8_part3``,
       ``malformed_load8_part4``, ``malformed_load8_part5``,
       ``malformed_load8_part6``, ``malformed_load8_method``,
       ``truncated_wormhole8``, ``hotspot_class0_8``, ``double_bit_head8``,
       ``store_full_escape8``, ``disable_in_flight8``, ``trickle_sink8``,
       ``two_ackers8``, ``bound_hotspot8``, ``bound_hotspot_mixed8``,
       ``lone_source8``, ``lone_source_medium8``, ``hot_spot_short8``,
       ``diagonal_flow``

Protocol models
---------------

The space and ordering protocol is model-checked with Murphi (rumur). The
message model (``space_msg``) runs with two sources and one destination, with
three sources, and with two destinations, and treats a message that a state
does not expect as an error. ``space_order`` checks the order of delivery,
``space_quota`` the weighted round robin of the grant unit, and
``order_pipe`` the egress decision pipeline. Beside them, 16 deliberately
broken copies of the models must each fail with their own message. The
ordering protocol models document describes the models and what they leave
out.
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
the model's counts. A frame that may be dropped can still be in the fabric at
that point, for example behind a port that has just left discard. The drain
waits until each such frame is seen at its port or the counters show every
frame taken at the ingresses as dropped there, delivered or retired, for up to
the progress bound of the slowest of them and one ``STALL_LIMIT``, before it
treats the frames not seen as retired.

The progress watchdog holds every good packet ``P`` whose destination drains
to the progress bound of the interface specification, evaluated on the
packets counted so far. When ``P`` is accepted, ``Y`` starts with the flits of
the packets to its port that are still in the fabric and were presented
within the age window of ``P`` or have reached the top age level. A packet
accepted later is added when it was presented within that window, when it
reaches the top level, or when ``P`` has reached the zero band, after which
every packet to the port that was not delivered or retired when ``P`` was
accepted is counted. A packet is taken to reach the top level 32,736 cycles
after its first beat was presented and the zero band 63,472 cycles after it,
one cycle ahead of the earliest cycle in which either can happen. It cannot see when a packet
leaves admission for the mesh, so a packet counts as in the fabric from the
transfer of its first beat. ``K`` is computed exactly from the weights and
``C0_RATE``, ``R`` is the drain interval that the test sets for its sinks and
sources, and ``S`` counts the stall events that the dead sink and trickle
tests produce. The wait ``A`` at admission for space cannot be seen at the
ports either. A waiting head holds TREADY of its port low, whether it waits
for a grant or, when no grant could cover it, for the acknowledgements of its
source's earlier packets, so ``A`` is taken as every cycle after the first beat
of ``P`` in which its source port held TREADY low. This bounds the wait of
``P``'s own head and of the heads ahead of it at the port. The watchdog
therefore cannot find a head that waits too long at admission, and the tests
that hold such a wait to a figure check it themselves. The watchdog scans every 64 cycles and checks each packet again
on its last beat, so a packet late by less than a scan interval also fails.

The counter check at the end of a test takes, at every node, ``RX_PACKETS``
equal to ``ORDERED_SENT`` plus ``OPEN_SENT`` plus the frames dropped for a
fenced flow, ``ADMIT_WAITS`` at most ``RX_PACKETS`` and ``SPACE_REQUESTS`` at
most ``ADMIT_WAITS`` plus the packets sent. A head asks at most once while it
waits, and once more in the decision that sends it when the send leaves less
free space than its cost.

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
   * - every appended head carries the expected number of its flow
     - egress checker assertion, which stands down for a flow reset without the fence until the flow is next reset after a ``FLOW_FENCE``
   * - a head of another epoch than its flow is retired at its decision with ``PROTOCOL``, and every appended head and promoted packet carries the epoch of its flow
     - egress checker assertions ``stale_by_epoch``, ``stale_retired_behind``, ``append_in_epoch`` and ``promote_in_epoch``, which never stand down
   * - no head is appended or left waiting with a number that a waiting or due packet of its flow holds, and a promotion moves the expected number on by one
     - egress checker assertions ``number_taken_once`` and ``promote_moves_forward``
   * - every head leaves admission with the epoch of its flow
     - admission checker assertion, with its own epoch per flow toggled by each ``FLOW_RESET``
   * - a refused ``FLOW_RESET`` write reaches no tile, a taken one always does, and the settling flag of a pair is set by its reset and held until the pair reads drained
     - register block checker and reset guard checker assertions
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
     - top
     - A frame from port 0 to the far corner breaks after its head has
       reached the egress, once by an early TLAST, once by an idle gap past
       ``GAP_LIMIT`` and once by an early TLAST while the sink holds the head.
       The packet ends with an error tail counted at the source and logged
       with its beat index, and it is delivered error-marked wherever its
       output had started. Afterwards a 20-flit stream on the same flow runs
       at no less than 90% of its rate before the fault, and frames between
       every pair of nodes on the XY path, in every class, are delivered.
   * - ``hotspot_class0``
     - top, 8x8
     - Every other source sends frames of 1 to 39 flits to one port at full
       rate, one class per source, first with the reset configuration and
       then with ``C0_RATE`` 96, ``C0_BURST`` 32 and weights 2, 8, 4 and 2.
       The window lasts until the port has sent ``T = 100 * (W + 2*L)``
       flits, with ``L`` = 39 the longest frame, so the allowance of the
       floors is 1% of it (9,400 flits for ``W`` = 16). Each class ``c > 0``
       must receive at least ``(1 - C0_RATE/256) * w_c / W * T - W - 2*L``
       flits, and class 0 at most ``C0_RATE/256 * T + C0_BURST + L`` flits
       plus ``w_0 / W`` of the rest, as the interface specification states.
       The port must carry at least 0.9 flit per cycle, and every class must
       have flits queued for the port throughout the window.
   * - ``double_bit_head``
     - top
     - A double-bit error is injected into header copy a, header copy b and
       control copy a of a head held in the local input buffer of its source
       router, one at a time. The packet is delivered whole and in order,
       ``HDR_REPAIRS`` counts one repair at that node and ``ERR_LOG0`` holds
       ``HDR_COPY`` with place 0 and the adaptive VC. A double-bit error in
       the payload of the head is found at the west input of the next
       router, counted there in ``ECC_UNCORRECTED``, and the packet is
       delivered error-marked.
   * - ``store_full_escape``
     - top
     - The sink of the far corner stops. Port 1 sends a 288-flit frame to it
       (lease 60) and then port 2 a 104-flit frame (lease 14), so every pool
       page is held by a packet in the store and the request that port 2
       makes ahead is never granted. Every other source fills its share with
       a one-flit and a 40-flit frame. Port 0 then sends a one-flit packet and
       a 40-flit packet, the rest of its share, which must both be sent (one
       open, one ordered on the escape VCs) and taken by the full store. The
       second asks ahead for 12 pages behind the empty pool, and the 20-flit
       packet after it waits, so port 0 counts exactly one request and one
       wait, all while the sink is stopped. Everything is delivered in
       order within the progress bound counted from the restart, with no
       stall event or discard.
   * - ``disable_in_flight``
     - top
     - A port loaded by two thirds of the sources is disabled with packets in
       flight to it and enabled again 3,000 cycles later. Each packet in
       flight is delivered whole, cut with a closing beat or retired, and in
       every flow those not delivered whole are consecutive. ``TX_PACKETS``,
       ``TX_FLITS`` and ``TX_DISCARDS`` of the port agree with what was seen,
       no stall event or error delivery is raised, and the other ports
       deliver in every 500-cycle interval.
   * - ``malformed_load8_part1`` to ``malformed_load8_part6``
     - top8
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
   * - DR-2
     - ``large_head``, ``large_head_class0_priority``
     - egress
     - 288-flit heads among shorter packets at a loaded port. Each is
       delivered within the progress bound.
   * - DR-3
     - ``dead_sink``
     - top
     - A dead sink holds the first beat of a 288-flit packet, then 288-flit
       packets arrive from two sources and 20-flit frames from the first.
       Traffic between other ports keeps its rate after the stall limit.
   * - DR-4
     - ``ecc_double_header``
     - router
     - Double-bit errors in the type copies of a body flit and an error tail
       and in each header copy of a buffered head. VCs are released exactly
       once.
   * - DR-5
     - ``line_rate``, ``line_rate_discard``
     - egress
     - Back-to-back one-flit packets at one per cycle, in normal operation and
       in discard, sustain one packet per cycle.
   * - DR-6
     - ``latency8``
     - top8
     - One packet at a time over every distance. Latency at most ``3*H + 8``
       and reported against ``3*H + 7``, one cycle of it in the admission stage
       register.
   * - DR-7
     - ``throughput8``
     - top8
     - The throughput setup of the specification at offered load 1.0.
       Accepted throughput at least 0.40, four-class mix reported beside it.
   * - DR-8
     - ``stream``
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
     - Every source alternates short frames between the nodes one hop away
       in x and in y, then two hops away, so that the two acknowledgements
       reach it together. Every flow is delivered in order, no protocol
       assertion fires and no error is logged.
   * - DR-11
     - tile synthesis
     - syn
     - Cells, flops and macros of one tile.
   * - R2-2
     - ``trickle_sink``
     - top
     - With ``STALL_LIMIT`` at 600, the sink of one port takes one beat every
       584 cycles for three intervals of twice the limit, and the port must
       count no stall event and no discard. The sink then takes one beat
       every 616 cycles for six intervals. The testbench counts the runs of
       600 cycles with TVALID high and TREADY low, and the port must count
       at least one stall event and no more than those runs. Three sources
       keep frames waiting for the port, and the other ports deliver in every
       interval. Afterwards every frame cut by the discard ends with a
       closing beat and the counters of the port agree with what was seen.
   * - R2-3
     - ``random_heavy_seed1``, ``random_heavy_seed2``
     - router
     - Heavy random traffic on every input keeps heads competing for the same
       output VCs across overlapping iterations. The ownership assertion of
       the checker holds and no credit goes negative.
   * - R2-4
     - ``stall_held_last``
     - egress
     - The sink stalls on a beat with TLAST and returns. No closing beat is
       sent and the packet counts as delivered.
   * - R2-5
     - ``hotspot_far8``
     - top8
     - Every source sends to one port. The far sources receive within 15% of
       the mean share.
   * - R6-1, R6-3
     - ``bound_hotspot8``, ``bound_hotspot_mixed8``
     - top8
     - Every other source keeps 288-flit frames waiting for port 0, so fair
       waits reach ``(NODES - 1) * 288`` cycles. Every packet is delivered
       within the progress bound (see `Progress bound under a hot spot`_).
   * - R6-4
     - every top-level test
     - top, 8x8
     - The progress watchdog counts the packets ahead of ``P`` by the cycle
       their first beat was presented, including one held at its source past
       the age window.
   * - R7-1
     - ``bound_weighted``, ``bound_weighted_class3``
     - top
     - A slow class waits past the zero band at port 0. Every packet is
       delivered within the progress bound, and no packet leaves after more
       later packets of its path than round robin allows (see `Age order
       under a slow class`_). The test passes with and without the change of
       the row, so it does not cover the row.
   * - R7-3
     - ``bound_weighted_held``
     - top
     - The first beat of a 288-flit frame is held at its source for more
       than 63,472 cycles, and the frame is delivered within the progress
       bound with condition 3 applied from its first beat in.
   * - F-1
     - ``state_lost_static``, ``state_lost_progress``
     - top
     - A descriptor word lost in both copies retires only its packet, and the
       port then takes further packets of the flow and a 288-flit packet (see
       `State table words lost in both copies`_).
   * - F-2
     - ``state_drain_sent``, ``state_drain_acked``, ``state_drain_expected``,
       ``state_drain_held``, ``state_drain_ingress``, ``state_drain_unacked``,
       ``state_lost_*_procedure``
     - top
     - One flow is fenced and reset by the software procedure while every
       other flow runs (see `Flow drain and reset`_).
   * - F-3
     - ``state_fenced_report``
     - top
     - Packets retired by a destination fence report ``FLOW_FENCED`` without
       the start bit.
   * - F-7
     - ``state_writeback_lost``
     - top
     - The other copy of a word whose write-back waits is damaged, and the
       flow is not fenced (see `Damage beside a pending write-back`_).
   * - R7-1
     - ``tier_age_top_next``
     - router
     - A class 1 head arrives at level 2047 and waits at its front until its
       birth is in the zero band or has wrapped. Its flit as sent is driven in
       again at the next router, where it must read 2047 and leave ahead of a
       head born 2,000 cycles before it arrived.
   * - R8-1
     - ``tier_age_top_body``
     - router
     - The body flits of a packet whose head left at level 2047 read 2047 at
       the next front, and no flit of a younger packet of the class leaves
       inside the old packet.
   * - R8-2
     - ``tier_age_top_escape``
     - router
     - A head that arrives with the stand-in waits 2,030 or 2,100 epochs
       behind the last 4 flits of an earlier packet on an escape VC, or 2,100
       behind the last 2, and one that arrives at level 1500 waits 3,000
       epochs behind 4. Each must read 2047 at its front and leave ahead of a
       younger head of its class.
   * - R9-3, R9-5
     - ``tier_age_escape_place``, ``tier_age_escape_limit``,
       ``tier_age_escape_limit_high``, ``tier_age_top_edge``,
       ``tier_age_escape_boundary``, ``tier_age_escape_boundary_high``
     - router
     - Heads on an escape VC arrive at levels 1023, 1024, 2046 and 2047, wait
       1 to 4 places behind their front, and reach it before, at and after
       the age limit of Classes and arbitration (3,968 epochs, or 5,120 after
       an arrival at 1024 or more), including moves to two places 1 or 2
       cycles before the limit and a birth that reads 3,967 epochs old in the
       last cycle of an epoch. Each must read the level that section gives.
   * - F-1
     - ``lost_static_*``, ``lost_progress_*``
     - egress
     - A table 2 or 3 word of an expected or a waiting packet is lost in both
       copies with other flows running, in the 4x4 and 8x8 sizes, and in the
       record variants a single-bit error is also written into the loss record.
       The packet is retired once, and every page and descriptor is free
       afterwards.
   * - F-4
     - ``fence_pair_seed1``, ``fence_pair_seed2``
     - admit
     - A head and an acknowledgement start fences in one cycle. The second start
       is reported in the next cycle.
   * - F-7
     - ``pending_lost``
     - admit
     - Copy 0 of a word is damaged and its write-back held behind 48
       acknowledgements, then copy 1 is damaged. The flow is not fenced and the
       word is repaired.
   * - F-11
     - ``lost_landing_*``
     - egress
     - A descriptor word is lost while the tail flit of its packet is still on
       the link, at a running, stalled and disabled port. A progress word
       written in the cycle of the take replaces the lost read, and the packet
       is delivered. In ``lost_landing_progress_error_flag`` and
       ``lost_landing_progress_error_flag_slot`` the lost word reads back with
       the error flag set, and the packet still leaves with the flag clear
       and no ``TX_ERROR_PACKETS`` count.
   * - F-2
     - ``drain_seed1``, ``drain_seed2``, ``reset_edge``
     - admit
     - ``DRAINED`` follows the packets in flight per destination against the
       model, and a head that meets the reset in the stage starts the flow at
       number 0.

Source fairness rule
--------------------

The router tests derive every age figure from the width of the zero band
(128 epochs), so the tests that hold a head until its birth reads 0 or has
wrapped arrive 324 cycles short of the band and are flooded long enough to
outlast it. The top-level tests program ``FAIR`` over APB after a reset and
observe every head on the link from the admission unit into the local router
with a probe bound to the admission unit. The bench computes the expected
birth of each head from the presentation cycle ``t_p`` of its frame, the
cycle the head is on that link and a lead counter per source kept by the
rule, and expects an adaptive head with bits [15:4] of ``t_p + floor(s/16)``.
The tile counter reads 0 in the first cycle after reset. After a head is sent in cycle ``t``
the counter holds ``s + n*PERIOD`` in cycle ``t + 1`` and falls from then on.
The progress bound watchdog of every top-level test takes
condition 3 from 63,472 cycles and widens conditions 1 and 3 by ``16 *
WINDOW`` cycles, using the largest ``WINDOW`` in effect since reset, because
a smaller value written later does not shorten leads already stamped.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Bench
     - Setup and check
   * - ``tier_age_future``
     - router
     - Class 1 heads wait behind a class 0 flood at east: one born 100
       epochs ago, one born in the present, one whose birth leads the clock
       by 1, 93, 127, 128 or 129 epochs on the adaptive or the escape VC, and
       one released shortly before the flood ends. The leading head must read
       0 at its front while its birth is ahead and the level its birth gives
       once the clock has passed it, and the heads must leave oldest first.
       A lead of 129 epochs is outside the band, so that head must read 2047
       and leave first.
   * - ``escape_clamp``
     - router
     - Packets with births 40 epochs ahead of the clock, and packets without
       a lead, leave on the escape and adaptive VCs of east and north and on
       the local port. With the rule off every flit leaves with birth plus
       ``AGE_HOP``. With it on, every leading flit sent on an escape VC of a
       network port must leave with the earlier of birth plus ``AGE_HOP`` and
       the epoch of its link cycle plus 1 plus ``AGE_HOP`` per hop from its
       source, and no other flit may change.
   * - ``fair_off``
     - top
     - With ``FAIR`` 0 every source sends 20-flit frames to the other nodes
       for 8,000 cycles, and every head must carry its presentation epoch.
   * - ``fair_saturate_alone``
     - top
     - Port 0 alone sends 20-flit frames for 20,000 cycles with the reset
       value of ``FAIR``, then port 5 sends one frame. Every head must carry
       the birth of the rule, and no stamp may lead its presentation epoch by
       more than ``WINDOW`` epochs. The lead must reach its cap, and the largest stamp
       lead must be at least ``WINDOW - 2`` epochs, because heads of 20 flits
       are at least 20 cycles apart. Some heads of port 0 presented before
       the frame of port 5 must have later stamps.
   * - ``fair_below_share``
     - top
     - Port 5 sends a 4-flit frame every 200 cycles while every other port
       saturates, once with the rule on and once with ``FAIR`` 0. Every head
       of port 5 must carry its presentation epoch, every other head the
       birth of the rule, and the mean latency of port 5 with the rule on
       must not exceed the mean with it off by more than one epoch (16
       cycles), because the rule leaves the births of port 5 unchanged and
       moves those of the other ports later. Both means are printed.
   * - ``directed``
     - csr
     - ``FAIR`` reads 0x00200028 after reset, keeps bits 11 to 0 and 22 to
       16 on writes by byte lane and reads 0 in every other bit. ``VERSION``
       reads 0x00010000 and a write to it is answered with ``pslverr`` and
       leaves it unchanged.

Routing modes
-------------

The admission checker predicts the mode of every head from the rule of the
interface specification, open when no packet of its flow is outstanding and
ordered otherwise, with its own outstanding counts and the acknowledgements
delayed by the cycles in which they reach the decision, and stops the run on
any other mode. It leaves a flow unchecked from a flow reset with packets of
the flow outstanding, or beside one of its heads, until the flow has drained.
The admission bench model applies the same rule and predicts every head
exactly.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Bench
     - Check
   * - ``lone_source_seed1``, ``lone_source_seed2``
     - top, 4x4
     - One source alone with every sink ready sends short frames to several
       flows, each case starting with every flow idle: 1,200 flits each of 1-,
       2- and 4-flit frames to uniform destinations in class 1, 1,200 one-flit
       frames to its own port in random classes, and bursts of four 1- to
       8-flit frames in two classes to one port, to two ports in one class and
       in one flow. Every phase must reach 0.90 flit per cycle at the ingress,
       from the first beat to the last.
   * - ``latency_ordered``
     - top, 4x4
     - From every source to every other port, a frame of 1 to 4 flits and
       right behind it a second frame of the same flow, which finds the first
       outstanding. The source must count one open and one ordered packet
       and no request or wait, and the second head must reach the port within
       ``3*H + 8`` cycles. The own port is left out, because its share of 2
       pages holds one packet, so a second packet there waits for a grant.
   * - ``escape_stall_open``, ``escape_stall_open_spaced``
     - top, 4x4
     - With ``STALL_LIMIT`` 4096, sink 3 holds TREADY low from the start and
       port 0 sends 140 one-flit class 1 frames to port 3 at line rate. Port
       0 holds 86 pages there, so before port 3 enters discard it must have
       sent 43 to 48 of them (43 into its space and up to 5 read ahead into
       the output stage and acknowledged) and waited at admission. From
       cycle 400 port 1 sends a pair of one-flit class 1 frames to port 2
       every 64 cycles (every 300 cycles in the spaced test) until cycle
       3,600. The second of a pair is sent ordered on the class 1 escape VCs
       of routers 1 and 2, which the packets to port 3 also take, and port 1
       must count one open and one ordered packet per pair. Every frame to
       port 2 must be delivered within 200 cycles of being handed to the
       driver, before port 3 enters discard. Port 3 then drains again and
       every frame is checked as in every other test.

Held destination space
----------------------

These tests check the rules of destination space at the ports and counters
of the 4x4 fabric, where the share of a source at another port is 12 pages,
the pool 74 pages and the cost of a packet of ``n`` flits ``max(2, ceil(n /
4))`` pages. Each names the wrong design it catches.

.. list-table::
   :header-rows: 1
   :widths: 24 48 28

   * - Test
     - Setup and check
     - Catches
   * - ``space_requests_seed1``, ``space_requests_seed2``
     - A source sends to a neighbour ``a`` and another port ``b`` of an idle
       fabric, with the counters read after each step. At ``a`` a 48-flit
       packet (cost 12) is sent into the share and asks ahead for 12 pages,
       1 request and no wait, and a 96-flit packet 2,000 cycles later fits
       the kept lease and asks ahead for 24, 1 request and no wait. At ``b``
       a 49-flit packet waits, asks for 12, is sent when the grant arrives,
       returns 11 and asks ahead for 13, 2 requests and 1 wait. With the sink
       of ``b`` stopped, seven more 49-flit packets, each after the previous
       one has entered and 500 cycles have passed, ask ahead for 26 and 34
       (holding 86 pages), the seventh waits with 8 pages free and no grant
       that could cover it and must not enter until the sink runs, 2
       requests and 1 wait.
     - a cost rounded the wrong way, no request after a send, a need of
       ``c - free`` without doubling, a request that no grant could cover, a
       lease returned when idle or at every acknowledgement
   * - ``space_drained``
     - With ``STALL_LIMIT`` 0 a 24-flit packet is held at a stopped sink.
       Bit ``d`` of ``DRAINED`` of the source reads 0 at every read over
       2,000 cycles, every other bit of every node reads 1, and bit ``d``
       reads 1 within 200 cycles of the last beat once the sink runs.
     - an acknowledgement at the head decision or at the append instead of
       at delivery, a bit that never returns to 1
   * - ``space_stopped_source_seed1``, ``space_stopped_source_seed2``
     - With ``STALL_LIMIT`` 0 and a stopped sink, a source sends ten 48-flit
       frames to it. It must send seven (1 open, 6 ordered) with exactly 3
       requests (12, 24 and 38 pages, holding 86) and 1 to 4 waits, because
       the second, third and fifth wait only when decided before the grant
       asked for ahead of them, and then hold TREADY low with the eighth
       waiting. Every other port sends frames of 1 to 16 flits at load 0.3 to
       ports other than the stopped one. Over an 8,000-cycle window each of
       them must have every flit it presented up to 300 cycles before the end
       delivered by the end, and every frame must reach its last beat within
       ``3*H + 8 + (n - 1) + 300`` cycles of its first beat in, the bound of
       ``stopped_sink_unlimited``. Load 0.3 queues far less than 300 cycles.
     - the old protocol, whose ordered packets wait in shared escape VCs
       behind a full store, a store that back-pressures the mesh, leases
       beyond the pool or none from it for a stopped port
   * - ``space_hotspot``, ``space_hotspot_corner``
     - Every other port sends four 288-flit class 1 frames to one port
       (port 0 in the corner test). All must be delivered in order. A 72-page
       packet needs a lease of 60 and the pool holds one, so the frames leave
       the port one at a time. The acknowledgement of each carries wanted,
       its source returns the lease at once, and the chosen source is granted
       and sends, so between frames come three messages and a head trip of
       at least ``3*H + 7`` cycles. Every gap between frames must be at least
       6 idle cycles, and the rate over the run at least 0.70 flit per cycle
       (123 cycles a gap), printed against 288/294, the most the pool allows.
     - no limit by the pool (back-to-back frames), a lease kept until the
       port has been idle for 128 cycles (at most 0.69) or for good
   * - ``space_weights``
     - With weights 4, 4, 4 and 0, four sources send three 288-flit class 1
       frames each to one port and, 400 cycles later, two sources three
       class 3 frames each. A class 1 source asks for its next packet when
       the acknowledgement of its previous one returns, right after its
       return makes the grant of the chosen request, so at each choice every
       class 1 source with frames left but those two has a request pending,
       and every class 1 frame must leave the port before the first class 3
       frame.
     - a grant unit that serves a class of weight 0 while another class
       requests, or serves sources by plain round robin
   * - ``recall_pool``
     - Port 1 sends two 100-flit frames to port 0 and stops, keeping a lease
       of 38 or 74 pages there. 2,000 cycles later port 2 sends a 288-flit
       frame to port 0, which asks for 60. It must be delivered within
       ``2 * NODES + 4 * M + 8`` cycles for its wait, with ``M`` allowed
       ``4 * D + 16`` cycles on the idle acknowledgement mesh, plus the
       progress bound with nothing ahead, and port 2 must count 1 request and
       1 wait.
     - no RECALL, or a source that ignores it, so an idle lease is never
       returned and the frame waits for ever
   * - ``grant_beside_acks_seed1``, ``grant_beside_acks_seed2``
     - Ports 1 to 4 and 6 to 15 send 1-flit class 1 frames back to back to
       port 0 for 36,000 cycles, every sink ready. At cycle 5,000 port 5
       hands a 64-flit class 1 frame to its driver (need 12). Its first beat
       must be taken within 300 cycles and its last beat delivered within
       ``NODES * (128 + 2 * NODES + 4 * M + 8) + 128 + n + 3*H + 8`` cycles,
       about 23,000, with ``M`` allowed 128 queued acknowledgements at two
       cycles each and four cycles a hop, and every frame is delivered once
       and in order. The delay is printed beside the 600 cycles that review
       row H-5 proposed, which the rules do not bound: the request can wait
       for up to 15 other requests of class 1, each granted only as the
       packets at port 0 drain.
     - an egress that sends every queued acknowledgement ahead of a grant,
       which holds the grant until the streams stop, 31,000 cycles later
   * - ``stopped_sink_pool``
     - With ``STALL_LIMIT`` 0 the sink of port 0 stops. Port 1 sends a
       288-flit and a 56-flit frame to it (leases 60 and 14, the whole pool,
       held by packets in the store). Port 2 sends a 60-flit frame to port 0
       (need 12, never granted) and then 1-flit frames to port 3, and port 6
       a 1-flit frame to port 7 every 100 cycles. Until cycle 30,000 every
       frame from 6 to 7 must be delivered within ``3*H + 8 + 100`` cycles of
       being handed over and port 2 must not take its first frame to port 3.
       ``STALL_LIMIT`` is then written to 4096, port 0 must count its stall
       within 4,200 cycles, and every frame from 2 to 3 must be delivered once
       and in order. Review row H-6 had port 1 send two 288-flit frames, but
       under the revised rules the second makes no request, because no grant
       could cover it, and leaves 14 pages that port 2 is granted.
     - a stopped port that holds traffic between other ports, a source that
       never resumes after discard
   * - ``lone_source_long_seed1``, ``lone_source_long_seed2``
     - Port 5 alone, every sink ready, sends 600 49-flit class 1 frames to
       uniform other ports and then 300 64-flit frames, each phase after 320
       idle cycles. Only the first packet to each port waits for a grant, and
       the lease it leaves (14 pages) covers every later one. Each phase must
       reach 0.90 flit per cycle at the ingress.
     - a lease returned when idle or between visits (review row H-2)
   * - ``lone_source_medium8``
     - 8x8 bench, node 27 alone sends 1,000 9-flit and then 500 16-flit class
       1 frames to uniform other ports, each phase after 1,100 idle cycles.
       The share there is 2 pages, so the first packet to each of the 63
       ports waits a request round trip (Known limitations), about 63 round
       trips against 9,000 flits. The 9-flit phase is therefore measured from
       the frame after the last first visit and the 16-flit phase whole, each
       at 0.90 flit per cycle or more, and the whole 9-flit rate is printed.
     - a lease returned when idle or between visits
   * - ``stream_short``
     - One flow of 3,000 1-flit frames back to back to a port one hop away.
       The share holds 6 packets, fewer than the acknowledgement round trip,
       so the stream asks ahead and doubles its holding until it covers the
       round trip. After the first 200 frames it must run at 0.97 flit per
       cycle or more at the ingress, and over the run at 0.90 or more.
     - pages given back at every acknowledgement while a request is
       outstanding (0.305 in review row H-1), a need that does not double
   * - ``reset_at_drained_seed1``, ``reset_at_drained_seed2``
     - Flow 2 to 9 in class 1 sends 30 frames of 1 to 8 flits, beside frames
       of the other classes from 2 to 9, while sink 9 is ready one cycle in
       four. Once every frame has been handed to admission, ``FLOW_FENCE``
       is written and ``DRAINED`` of node 2 is read with ``FLOW_RESET``
       queued to start in the cycle after the first read that gives 1. No
       packet may be retired (no ``EGRESS_DROP``, no discard), the next
       frame of the flow must land with sequence number 0 and be delivered,
       and every frame of the other classes must be delivered.
     - a ``DRAINED`` bit that reads 1 while a packet of the flow waits at
       the destination (review row H-10)
   * - ``hot_spot_short_seed1``, ``hot_spot_short_seed2``
     - Ports 1 to 15 each send 2,000 1-flit class 1 frames back to back to
       port 0, every sink ready. Every frame must be delivered once and in
       order, and port 0 must deliver at least 0.95 flit per cycle from its
       first beat to its last. The traffic is fixed, so both seeds give the
       same figure.
     - an egress that cannot carry an acknowledgement per packet beside its
       GRANTs and RECALLs (review row H-13)
   * - ``hot_spot_short8``
     - 8x8 bench, the 63 other ports each send 300 1-flit class 1 frames to
       port 27, with the check of ``hot_spot_short``.
     - as ``hot_spot_short``
   * - ``hot_spot_long``
     - Ports 1 to 15 each send 20 frames of 288 flits to port 0. Every frame
       must be delivered once and in order, port 0 must deliver at least
       0.85 flit per cycle, and while a source has a frame presented at its
       port no other source may have two frames delivered.
     - requests not served in turn, a pool that holds a lease longer than
       its packet (review row H-25)
   * - ``crossed_leases``
     - Port 1 sends 200 1-flit frames to port 10 and port 2 200 to port 9,
       with sinks 9 and 10 ready one cycle in two, so that both keep leases
       there. Port 1 then sends a 288-flit frame to port 9 and port 2 one to
       port 10 in the same cycle. Both must be delivered within 2,000 cycles,
       and each of ports 9 and 10 must have sent a RECALL.
     - a source that keeps its lease while its own head waits (review row
       H-18)
   * - ``reset_in_recall``
     - Ports 1 and 2 send 288-flit frames to port 9, and ``rst_n`` is low for
       one edge as soon as the first RECALL is seen leaving tile 9. Every
       port then sends 50 frames of 1 to 288 flits to uniform destinations.
       Every frame must be delivered once and in order, and the leases seen
       on the links must stay within every pool.
     - a lease or message that outlives ``rst_n`` (review row H-22)
   * - ``stopped_sink_stream``
     - With ``STALL_LIMIT`` 0 the sink of port 0 is stopped from the start,
       while ports 1 and 2 stream 1-flit frames to it and then send 1-flit
       frames to port 3. Neither may take its first frame to port 3 while the
       sink is stopped. Port 6 sends a 1-flit frame to port 7 every 100
       cycles, and each must arrive within ``3*H + 8 + 100`` cycles of being
       handed over. ``STALL_LIMIT`` is then written to 4096, port 0 must
       count its stall within 4,200 cycles, and every frame to port 3 must be
       delivered once and in order.
     - a request made ahead that holds traffic between other ports (review
       row H-26)
   * - ``diagonal_flow``
     - 8x8 bench, 10,000 1-flit class 1 frames from port 0 to port 63, then
       3,000 2-flit frames, every sink ready. The space that node 0 uses at
       node 63, counted from the admission probe, must never exceed 130
       pages, every frame must be delivered once and in order, and the
       2-flit phase must reach 0.95 flit per cycle.
     - held space beyond ``share + pool`` (review row H-16)

The admission and egress benches cover further cases of the review.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Test
     - Bench
     - Setup and check
   * - ``recall_edge``
     - admit
     - Source 5 holds a lease of 13 at node 9 with nothing used, and a RECALL
       is taken one cycle before, in and one cycle after the decision of a
       100-flit head. One cycle before, a RETURN of 13 and a REQUEST of 13
       must be sent and the head must wait. In the same cycle and one cycle
       after, the head must be sent with a REQUEST of 25 and no RETURN.
       ``used`` must never exceed ``12 + lease`` (review row H-9).
   * - ``lease_ceiling``
     - admit
     - 3,000 1-flit packets to node 9 with acknowledgements 60 cycles after
       their heads and grants 12 cycles after their requests. The needs must
       be 12, 24 and 38 in that order, ``lease`` must reach 74 and never
       exceed it, no REQUEST may follow, and no more than 43 packets may be
       outstanding (review rows H-11 and H-21).
   * - ``own_cover``
     - admit
     - A stream of 1-flit packets to node 9 reaches a lease of 74 and stops
       with 41 packets outstanding, a RECALL returns 4 pages, and a 288-flit
       head follows with the acknowledgements one per cycle. After the
       RETURN of 4 no RETURN and no REQUEST may be sent, and the head must be
       sent within 6 cycles of the 36th acknowledgement (review row H-17).
   * - ``late_recall``
     - admit
     - A RECALL from node 9 with lease 0 and nothing used must send nothing
       and report nothing. A 100-flit head to node 9 with a 60-flit packet
       outstanding there then asks, a RECALL arrives and then its GRANT. The
       head must be sent within 6 cycles of the grant, and ``used`` must
       never exceed ``12 + lease`` (review row H-19).
   * - ``far_flow_rate``
     - admit
     - 3,000 1-flit packets from node 0 to node 15 with acknowledgements
       after 35 cycles and grants after 22 must run at 0.97 packet per cycle
       or more (review row H-23).
   * - ``sequence_wrap``
     - admit
     - 4,500 1-flit packets of one flow, so its numbers wrap past 4095, each
       head carrying the next number modulo 4096.
   * - ``fence_waiting``, ``fence_waiting_mesh8``
     - egress
     - A flow loses its expected number word while its packet 1 waits for
       packet 0. Packet 2 finds the word lost, and the fence it starts must
       retire the waiting packet, packet 0 as it lands and packet 2, three
       discards with a ``FLOW_FENCED`` report. After the procedure the flow
       delivers again from number 0.
   * - ``follower_latency``, ``follower_latency_mesh8``
     - egress
     - A leader of 1 to 4 flits on an adaptive VC and a follower of its flow
       on the escape VC, landing 1 to 10 cycles after the tail of the leader,
       160 pairs. The leader must leave at link rate behind its bypassed
       head, and the first beat of the follower must leave 2 cycles after its
       head is on the link, as for an open head.

The shares of classes of nonzero weight are not tested at a hot spot. The
bound of the interface specification gives class ``c`` at least ``w_c / W``
of the pages granted less ``2 * w_c + 499`` pages, about seven 72-page
grants, which a run of a few dozen grants cannot tell from plain round robin.

On the present RTL every 4x4 and unit test of this section passes, apart from
the known failures ``hot_spot_short_seed1``, ``hot_spot_short_seed2``,
``hot_spot_long``, ``own_cover``, ``follower_latency`` and
``follower_latency_mesh8``, which were not run. ``sequence_wrap`` and the
``fence_waiting`` tests were added after that run, and the 8x8 tests are not
yet measured on the held-space RTL. The tests that print a figure gave the
following.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``space_hotspot``, ``space_hotspot_corner``
     - 0.868 and 0.845 flit per cycle at the hot port with 288-flit frames,
       against at most 0.980 that the pool allows
   * - ``recall_pool``
     - last beat out 345 cycles after the first beat in, against a bound of
       13,678
   * - ``grant_beside_acks_seed1``, ``_seed2``
     - the 64-flit frame delivered 613 cycles after it was handed over, beside
       the review figure of 600 and within the limit of 22,856
   * - ``crossed_leases``
     - the crossed frames delivered 642 cycles after they were handed over,
       with one RECALL from each of nodes 9 and 10
   * - ``lone_source_long_seed1``, ``_seed2``
     - 0.988 flit per cycle with 49-flit and 1.000 with 64-flit frames
   * - ``stream_short``
     - 0.993 flit per cycle over 3,000 frames, 1.000 after the first 200
   * - ``far_flow_rate``
     - 3,000 flits in 3,063 cycles

Performance and reset tests
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Bench
     - Check
   * - ``fairness8``
     - top8
     - every source within 15% of the mean at offered load 1.0, forced dimension order printed beside it
   * - ``reset``
     - top, 4x4
     - reset under full traffic, then new traffic is delivered exactly as after power-up
   * - ``reset_mid_traffic``, ``reset_mid_traffic_mesh8``
     - egress
     - reset under traffic, then a head on the link in the first cycle after reset, and new traffic delivered as after power-up
   * - ``reset_single_edge``
     - top, 4x4
     - as ``reset`` with ``rst_n`` low for exactly one edge
   * - ``reset_edge_read``
     - top, 4x4
     - eight resets of one edge, each a cycle further into a counter read, with traffic and counters checked after each
   * - ``reset_edge_seed1``, ``reset_edge_seed2``
     - router
     - four resets of one edge while every input sends, then random traffic as after power-up
   * - ``fifo_reset_edge``, ``skid_reset_edge``
     - prim
     - resets of one edge with entries held and the caller still pushing, popping or stalling
   * - ``random_seed1`` and the other ``random_*`` tests
     - every unit bench and top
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
for the whole phase. Frames from or to a disabled port are dropped at the
ingress, so the last phase keeps loading frames in the same random shares
until 3,000 frames have been admitted in all, adding at most half the frame
count. A run that still admits fewer than 3,000 fails. A third of the way into each phase the class weights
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

Configuration changes under traffic
-----------------------------------

The ``random_modes`` lines run ``random_long`` with ``+modes=1``. In place of
the single change a third of the way into each phase, the test makes one
change every 100 to 400 cycles for as long as the sources send. It toggles
``xy_only``, writes new class weights (1 to 8), ``C0_RATE`` (8 to 128) or
``C0_BURST`` (4 to 256), or disables one port. Before a disable, every source
sends 30% of its frames to that port for 200 to 600 cycles, and it goes on
doing so while the port is disabled (600 to 2,500 cycles) and for 100 to 600
cycles after the port is enabled again. One port is disabled at a time, and a
port disabled for the whole phase is not chosen. Each line runs three phases
of 800 frames and tops up the last phase until 2,000 frames have been
admitted. The ``faults`` seed makes 1% of the frames malformed, as in
``random_long``.

The model takes the outcome of every frame to or from a toggled port from the
cycle in which its first beat is transferred, counted from the edge that ends
the access phase of the enable write. Where the specification leaves the
outcome free, every outcome in the table is accepted and no other.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Frame or packet
     - Outcome accepted
     - Specification
   * - first beat before the end of the access phase
     - as with the old enable
     - Reset and configuration
   * - first beat at the end of the access phase or within 8 cycles after it
     - dropped at the ingress with the kinds of the disabled value, or
       admitted and then free as in the rows below
     - Reset and configuration, Simultaneous events (register write while a
       frame starts)
   * - first beat later, while the port is disabled
     - dropped at the ingress, ``DEST_DISABLED`` to the port or
       ``PORT_DISABLED`` from it, counted in ``RX_DROPS``
     - Errors (error outcomes)
   * - admitted from the port before the disable took effect
     - delivered whole
     - Reset and configuration (per packet)
   * - admitted to the port before the disable took effect
     - delivered whole, cut with a closing beat, or retired, and in each flow
       those not delivered whole form at most one run per discard period
     - Simultaneous events (port disabled while a frame to it is in flight),
       Stall and discard
   * - admitted to the port after the enable write, until 64 cycles after the
       first cycle, more than 8 cycles after the write, in which the port
       presents no beat and has no frame open
     - delivered whole or retired
     - Stall and discard (leaving discard)
   * - admitted to the port later
     - delivered whole
     - Stall and discard
   * - retirement at the toggled port
     - ``PORT_DISABLED`` or ``EGRESS_DROP``, neither ``ERROR_DELIVERY`` nor
       ``STALL``
     - Error kinds, Stall and discard

The port leaves discard only when its ready queue is empty and no packet is
being read from the store, which the pins do not show, and the specification
gives no bound on how long that takes after the enable write. The 64 cycles
are the allowance of the bench for it. Frames that may have been dropped at
the ingress take no sequence number, so they are left out of the run check.

The counters are checked after each phase against the following relations,
where a frame that met an enable write and was not delivered counts either as
a drop at its source or as a retirement at its destination.

* ``RX_PACKETS + RX_DROPS`` equals the frames taken at the node.
* ``RX_DROPS + RX_ERROR_TAILS`` exceeds the certain drops and body errors by
  no more than the frames from the node that met an enable write and were not
  delivered, and by at least those of them whose destination did not change.
* ``TX_PACKETS - TX_ERROR_PACKETS`` equals the frames seen whole at the port,
  ``TX_FLITS`` equals the beats seen less one closing beat per cut frame, and
  ``TX_ERROR_PACKETS`` is zero without malformed frames.
* ``TX_PACKETS + TX_DISCARDS`` less the frames seen lies between the admitted
  frames to the port that were not delivered and all frames to the port that
  were not delivered.
* ``STALL_EVENTS`` and the ECC counters are zero, and the sums over all nodes
  of ``RX_PACKETS`` and of ``TX_PACKETS + TX_DISCARDS`` are equal.

``ERR_LOG0`` must hold the record of an erroring frame as in ``random_long``,
a record that a frame which met an enable write can make, or, when the first
disable write of the phase ended no later than 64 cycles after the earliest
last beat of an erroring frame, a ``PORT_DISABLED`` or ``EGRESS_DROP`` record
of the toggled port that names the source and class of a frame cut or retired
there. ``ERR_LOG1`` must lie between the certain ingress reports and that
number plus the possible ones, one per error tail and ``TX_DISCARDS`` of the
phase.

After a change of the class weights, ``C0_RATE`` or ``C0_BURST``, every packet
in flight keeps the larger of its bounds under the old and the new settings,
and so does every packet accepted in the 10 cycles after the write. Forced
dimension order needs no change of the bound.

All three lines pass, in 85 to 92 s of wall time each on the shared machine.
A run simulates 26,870 to 30,692 cycles with six to eight disables, eight to
twelve changes of ``xy_only`` and 22 to 30 writes of the other settings. At the
toggled ports 44 to 74 packets are retired and five are cut with a closing
beat per run, and 3 to 15 frames meet an enable write.

Egress ECC injection
--------------------

The ``ecc_egress`` test flips one or two bits of one payload word as it is
written into the reorder store or a landing buffer of a random destination,
twice for each of the four combinations. The sink of the destination is held
low until the fault has been applied. For the landing buffer, three other sources
first send 100-flit packets of another class to the stopped sink, and the
target follows ``fill_wait`` cycles later (400 by default). A fault that is not applied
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

Two unit tests check that a double-bit payload error is counted once. The
router test ``ecc_poisoned_payload`` drives flits on the west input that
arrive poisoned with a double-bit payload error, poisoned with a single-bit
payload error, or unpoisoned with a double-bit payload error. Only the last two
are counted, as ``ECC_UNCORRECTED`` with ``ECC_DOUBLE`` and as
``ECC_CORRECTED`` with ``ECC_SINGLE``, and every such flit leaves poisoned.
The egress test ``ecc_double`` sends 40 packets, each with one double-bit
payload error in a flit after the head, placed in turn on the link, on the link
in a flit that arrives poisoned, in the landing payload RAM and in the store,
and one packet carries a poisoned flit with a clean payload. Every packet is
delivered error-marked and counted once in ``TX_ERROR_PACKETS``, and
``ECC_UNCORRECTED`` and ``ECC_DOUBLE`` count one at the place where the error
arose and none for a poisoned arrival.

State table ECC injection
-------------------------

The ``state_ecc`` test damages one word written into one copy of a state
table RAM, once with one flipped bit and once with two, in each of the eight
RAMs of the five tables. The copy and the bits are drawn at random over the
whole coded word. While the fault is armed only the flow under test is active
at the node, because the fault hook takes the next write of the RAM whatever
its address. Each case is arranged so that exactly one checked read finds the
damaged word before it is written again, and that read comes long after the
damaging write.

.. list-table::
   :header-rows: 1
   :widths: 16 12 32 40

   * - RAM
     - Node
     - Damaged write
     - Read that finds it
   * - table 0, head
     - source
     - head of the first packet sent
     - head of the second packet of the flow
   * - table 0, acknowledgement
     - source
     - head of the first packet sent
     - acknowledgement of the first packet
   * - table 1, head
     - source
     - acknowledgement of the first packet
     - head of the second packet
   * - table 1, acknowledgement
     - source
     - acknowledgement of the first packet
     - acknowledgement of the second packet
   * - table 2
     - destination
     - admission of the target, matched by its source and class
     - target taken from the ready queue after two packets of another source
       that the stopped sink held, the first a landing VC long so that the
       reader stays on it
   * - table 3
     - destination
     - the target's tail, matched by the tail bit
     - as table 2
   * - table 4, decision bank
     - destination
     - advance by the first packet of the flow
     - decision of the second packet (16 flits), held unacknowledged at the
       stopped sink, with the third sent ordered behind it
   * - table 4, promotion bank
     - destination
     - advance by a promoted packet of the flow
     - decision of the next head of the flow

In the admission cases a packet on another flow of the same source goes
between the first and second packets. Every packet must be delivered whole,
in order and without the error flag. A single-bit error must count
``ECC_CORRECTED`` once and a double-bit error ``ECC_UNCORRECTED`` once, at the
node, and the other counters must agree with the model. ``ERR_LOG0`` must hold
``ECC_SINGLE`` or ``ECC_DOUBLE`` with that node, place 7 and the table number,
``ERR_LOG1`` must count one report and ``IRQ_STATUS`` must hold that kind
only. The open and ordered counts of every sending node must match the mode
rule, open when nothing of the flow is outstanding, and its ``SPACE_REQUESTS``
and ``ADMIT_WAITS`` must not rise, because every case stays within the share.
The second packet of the table 4 case is open and the third ordered, and the
count must rise while the sink is still stopped.

The egress keeps table 4 in two banks (``gen_bank[0]`` written by the
decisions and ``gen_bank[1]`` by the promotions), and a decision reads the
bank that holds the newest word of its flow. The promotion bank is written
only when a waiting packet is promoted, which needs a packet of the flow to
land ahead of its predecessor. The cases above send the flow through an idle
mesh, where that does not happen, so the promotion bank cases of
``state_ecc``, ``state_scrub``, ``state_lost_check`` and
``state_lost_check_procedure`` fail at the fault hook (no write reaches
``gen_bank[1]``) until they are given such a stimulus.

The bits to flip are drawn over the coded word, whose width is read from the
probe bound to every ``phk_ram_ecc`` (``dv/top/phk_state_probe.sv``). A bit
beyond the word would change nothing, so a narrower table would otherwise
leave a single-bit case without a fault and turn a lost-word case into a
single-bit one.

With two short lead packets in the table 2 and 3 cases, the output stage reads
both ahead of the stopped sink and the reader takes the target in the cycle
after its descriptor is written. That read gets the forwarded word and, as the
interface specification states, finds nothing.

State table scrub and two kinds in one read
-------------------------------------------

A read that finds an error in a copy writes the good word back, so one fault
is counted once however often its word is read. The ``state_scrub`` test
damages one copy of one word in each of the eight RAMs, once with one flipped
bit and once with two, as ``state_ecc`` does. In two RAMs the word can be read
again before it is written, and there the case is arranged so that it is read
twice before its next write.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - RAM
     - Damaged write
     - Reads before the next write
   * - table 0, acknowledgement
     - head of the third packet, sent ordered while the second (16 flits,
       open) is held unacknowledged at the stopped sink
     - acknowledgements of the second and third packets once the sink runs
       again
   * - table 1, head
     - acknowledgement of the first packet
     - heads of the second packet (held as above) and of the third (ordered)

In the other six RAMs every read of the word either rewrites it or is the only
one before the next write, so they use the setups of ``state_ecc``. Four more
packets of the flow follow every case. The node must count the fault once in
``ECC_CORRECTED`` or ``ECC_UNCORRECTED``, and ``ERR_LOG0``, ``ERR_LOG1`` and
``IRQ_STATUS`` are checked as in ``state_ecc``. A probe bound to every
``phk_ram_ecc`` (``dv/top/phk_state_probe.sv``) counts the cycles in which each
RAM is read, and the two cases above fail when the RAM is read fewer than two
times between the damaged write and the next write of the word. Only the flow
under test uses the RAM in that window, so these reads are reads of the
damaged word. The probe also prints the cycles in which the error flags of the
RAM are high. They are high in many cycles without a read, so that figure
does not count reads.

The ``state_two_kinds`` test arms a single-bit fault for one copy and a
double-bit fault for the other copy of the same write, in the head RAMs of
tables 0 and 1 and the decision bank of table 4, with the setups of
``state_ecc``. The read that finds them reports ``ECC_SINGLE`` and
``ECC_DOUBLE`` in one cycle at one unit. Both ``IRQ_STATUS`` bits must be set,
``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` must count one each, ``ERR_LOG0``
must hold ``ECC_SINGLE`` with place 7 and the table number, and ``ERR_LOG1``
must count two reports.

State table words lost in both copies
-------------------------------------

The ``state_lost`` tests flip the same two bits of one write into both copies
of one RAM, one test per RAM (plusarg ``ram``, 0 to 7 in the order of the
``state_ecc`` table). Each test runs the same traffic twice, without the fault
and then with it, and then resets the flow with ``FLOW_RESET``.

.. list-table::
   :header-rows: 1
   :widths: 20 26 26 28

   * - Test
     - Damaged write
     - Read that loses the word
     - Outcome checked
   * - ``state_lost_sent_head``
     - head of the first packet
     - head of the second packet
     - second and later frames dropped at admission, fence start for table 0
   * - ``state_lost_sent_ack``
     - head of the first packet
     - acknowledgement of the first packet
     - acknowledgement absorbed, later frames dropped, fence start for table 0
   * - ``state_lost_acked_head``
     - acknowledgement of the first packet
     - head of the second packet
     - as ``state_lost_sent_head``, table 1
   * - ``state_lost_acked_ack``
     - acknowledgement of the first packet
     - acknowledgement of the second packet
     - as ``state_lost_sent_ack``, table 1
   * - ``state_lost_static``, ``state_lost_progress``
     - as in ``state_ecc``
     - as in ``state_ecc``
     - target retired and never at the port, ``ECC_DOUBLE`` with table 2 or 3
       its only report, flow not fenced, store space returned
   * - ``state_lost_select``
     - advance by the first packet, decision bank
     - decision of the second packet, held unacknowledged at the stopped sink
     - second and later packets retired, fence start and ``EGRESS_DROP`` for
       the second packet, table 4
   * - ``state_lost_check``
     - advance by a promoted packet, promotion bank
     - decision of the next head of the flow
     - as ``state_lost_select``, because a word lost in either bank fences
       the flow

After the read that loses the word, 24 frames of 20 flits of another flow of
the same class are sent, with four more frames of the flow under test among
them. The other flow runs from the source to a third node for tables 0 and 1
and from a third node to the destination for tables 2 to 4. Its time from the
first beat accepted to the last beat delivered must not exceed the time
without the fault by more than 5% and 16 cycles.

In the table 2 and 3 cases every page of the store at the stopped sink is
then taken: a packet of the share from every other source, one into the 2
pages of the own port, and the pool of 74 pages by a 288-flit packet (72
pages) and an 8-flit one. The sink then runs, and all of them must be
delivered intact. A store that lost pages to the retired target runs out
before the last head, and one that counts pages it does not have writes over
live data.

The node that reads the word must count ``ECC_UNCORRECTED`` once for the read
that loses it. In the head RAMs of tables 0 and 1 and in table 4 every later
head of the fenced flow is decided against the lost word, which is never
written again, so each frame dropped at admission and each head retired at
the destination counts once more. A frame
dropped at a fenced source must count in ``RX_PACKETS``, ``RX_FLITS`` and
``RX_DROPS`` and in no mode counter, and a packet retired by a destination
fence in ``TX_DISCARDS``. The delivered packets of the flow must be a prefix of
the frames sent, no packet may be delivered twice, and a packet that the
destination fence must retire must never reach the port. ``IRQ_STATUS`` must
hold ``FLOW_FENCED`` and ``ECC_DOUBLE`` (and ``EGRESS_DROP`` for the packet
whose decision starts a destination fence) and nothing else, ``ERR_LOG0`` must
hold the fence start with the flow, the start bit and the table number, and
``ERR_LOG1`` must count the reports of the start cycle and those of every
later frame dropped or packet retired (two at a destination fence, the fence
and the double error of the decision read). A lost descriptor word must retire exactly
the target, count it once in ``TX_DISCARDS`` and ``ECC_UNCORRECTED``, and
leave ``ECC_DOUBLE`` at the destination with place 7 and the table number as
the only report (``ERR_LOG1`` one).
``FLOW_RESET`` is written 100 cycles after the flow has drained and must read
back. Three more frames of the flow must then be delivered, each sent open,
without a new report.

The ``_procedure`` variants of the table 0, 1 and 4 cases (plusarg
``procedure``) reset the flow by the full procedure of the interface
specification. The traffic of the test has drained by then, so the line card
holds no frame of the pair. ``FLOW_FENCE`` is written and read back, bit ``d``
of ``DRAINED`` of the source is read until it is 1 (at most 20,000 cycles),
``FLOW_RESET`` is written, and the error log is cleared and must read 0. The
heads of the three frames after the reset must land with the numbers 0 to 2.

Retirement reports of a fenced flow
-----------------------------------

The ``state_fenced_report`` test runs the table 4 decision bank case of
``state_lost`` with the fault, then clears ``IRQ_STATUS`` and the error log
and sends four more frames of the fenced flow, 300 cycles apart so that each
is sent open and retired on its own. ``TX_DISCARDS`` of the destination must
rise by four, ``IRQ_STATUS`` must hold ``FLOW_FENCED`` and ``ECC_DOUBLE``
only (each decision reads the lost word), ``ERR_LOG0`` must
hold ``FLOW_FENCED`` at the destination with the source and class and without
the start bit, and ``ERR_LOG1`` must count eight reports. The flow is then reset
as in ``state_lost``.

Flow drain and reset
--------------------

The ``state_drain`` tests take one flow through the reset procedure of the
interface specification while every source keeps two frames of 1 to 24 flits
queued, to destinations and classes drawn uniformly, and every sink holds
TREADY high. The flow is fenced by a word lost in both copies (plusarg
``table``).

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Test
     - Fence
     - Damaged write and lost read
   * - ``state_drain_sent``
     - table 0, source
     - head RAM written by the head of the first packet, lost at the head of
       the second
   * - ``state_drain_acked``
     - table 1, source
     - head RAM written by the acknowledgement of the first packet, lost at
       the head of the second
   * - ``state_drain_expected``
     - table 4, destination
     - decision bank written by the advance of an open packet, lost at the
       decision of the ordered packet sent right behind it
   * - ``state_drain_held``
     - table 0, source
     - as ``state_drain_sent``, with the first packet (16 flits) held
       unacknowledged at the stopped sink

The fault hook takes the next write of the RAM whatever its address, so the
other traffic of the source pauses while a source fault is armed. The
decision bank fault matches the expected number that the open packet writes, and the flow
first sends 100 one-flit packets so that no other flow to the port reaches
that number during the test. When the ordered packet lands ahead of the open
one, it waits ahead of its expected number and is promoted into the other
bank, so the damaged word is not read, and the pair is sent again, up to eight
times.

Three more frames of the flow follow the fence, 300 cycles apart so that each
is sent open. The test waits for ``FLOW_FENCED`` in ``IRQ_STATUS`` and checks
the fence start in ``ERR_LOG0``. It then takes back the frames from the source
to the port that its line card still holds, in every class, lets the frame in
progress finish, writes and reads back ``FLOW_FENCE``, reads bit ``d`` of
``DRAINED`` of the source until it is 1 (at most 40,000 cycles), writes and
reads back ``FLOW_RESET`` and starts the frames from the source to the port
again 10 cycles later. Six frames of the flow follow. The second comes right
behind the first, so it is normally sent ordered while the first is
outstanding. They must be delivered in order without a new
error report. Every other flow must be delivered exactly once and in order
throughout, and the counters and ``IRQ_STATUS`` are checked at the end as in
the ``state_lost`` tests. Before the traffic starts, every bit of ``DRAINED``
of an existing destination must read 1 and every other bit 0.

In ``state_drain_held`` the first packet of the flow is a landing VC long and
held at the stopped sink, more than the output stage reads ahead, so it has not
been acknowledged. Every read of ``DRAINED`` in the 3,000 cycles after
``FLOW_FENCE`` must give 0, and the test fails on a read of 1 or when the
packet leaves the port. The sink then runs and the procedure goes on.

The beats delivered per cycle over all ports are printed for a window before
the fence, for the time from the fence to the reset and for a window after
it. They are not checked.

===========================  ==============================  =================================================
Test                         Main                            With rows F-1 to F-3 and F-7
===========================  ==============================  =================================================
``state_drain_sent``         fails, ``DRAINED`` answers      passes, 6 frames in order after the reset, 11.26,
                             with ``pslverr``                11.69 and 11.67 beats per cycle
``state_drain_acked``        fails as above                  passes, 11.42, 11.48 and 12.10 beats per cycle
``state_drain_expected``     fails as above                  passes, fence at the first attempt, 11.69, 11.47
                                                             and 11.18 beats per cycle
``state_drain_held``         fails as above                  passes, 429 reads of 0 while held, 11.72, 10.91
                                                             and 11.76 beats per cycle
===========================  ==============================  =================================================

In the source cases ``DRAINED`` already reads 1 at the first read after
``FLOW_FENCE``, because the packets sent before the fence have long been
acknowledged, so only ``state_drain_held`` sees the bit at 0.

Packets held across the procedure
---------------------------------

Two more tests run the procedure on a flow that no lost word has fenced, with
the same traffic from every other source. Three frames of the flow are
delivered first, so that its numbering has moved on from 0.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Held across the procedure
   * - ``state_drain_ingress``
     - a one-flit frame of the flow, accepted at the source before
       ``FLOW_FENCE`` and kept in the ingress until after ``FLOW_RESET``
   * - ``state_drain_unacked``
     - a 16-flit packet of the flow held unacknowledged at the stopped sink of
       the port, and a short packet sent ordered right behind it

In ``state_drain_ingress`` a third port is stopped once the traffic to it has
left the fabric. The leases that sources kept there are free, so the RECALLs
of the source's requests bring them back. The source fills its share and the
whole pool there with seven 48-flit packets and one of 8 flits, 86 pages, and
a one-flit packet to the third port then waits at admission with no grant
that could cover it, with the frame of the flow right behind it. The frame
must be accepted within 50 cycles, and the source must have sent 1 open and
7 ordered packets, waited at least once and handed 9 packets to admission
(``RX_PACKETS``), so the frame is still in the ingress. The requests and the
other waits depend on the lease the source kept from the traffic before and
on the grant times, and are printed. It must neither land nor be delivered until the
third port runs again, which happens after step 5. Six frames of the flow are
restarted behind it. The held frame must be delivered first. No port shows the
sequence number, so it is read from the landing probe
(``dv/top/phk_landing_probe.sv``), and the heads of the flow that land at the
port after the reset must carry the numbers 0 to 6, each once. Every packet of
the flow is delivered, so every head must have landed. A held frame whose
number differs from the expected number at the port also arrives out of
sequence and raises ``PROTOCOL``, which fails the ``IRQ_STATUS`` check. The
numbers are checked after every other check of the test, so a miss at the
probe does not hide the result at the ports.

In ``state_drain_unacked`` the port of the flow is stopped, and neither packet
is acknowledged, because the first is longer than the output stage reads
ahead. The sink is released 3,000 cycles after
``FLOW_FENCE`` at a rate of 10%, with at most 7 low cycles in a row, and
``DRAINED`` is read back to back from the first read until bit ``d`` is 1.
The bit must read 0 at the first read and at every read set up before the
sink has taken its first beat, because the held packet cannot be delivered
before then, and both heads must have landed when it reads 1. A packet is
acknowledged when its last flit is read from the store, so when the bit reads
1 at most 5 beats of the two packets (the output stage) may still be waiting
to be taken at the port, which carries nothing else. The two packets must be
delivered ahead of the six frames restarted after the reset, whose heads must
land with the numbers 0 to 5.

Both tests also require ``IRQ_STATUS`` without ``FLOW_FENCED``, ``ERR_LOG1``
at 0 after the clear of step 5 and ``RX_DROPS`` at 0 at every node, so a
held frame dropped by the fence of step 2 fails them.

The probe takes every valid head flit on the link into the landing unit. It
was first bound to ``arrival_head``, which the landing unit asserts only for
a head that finds its VC empty, because only that head is a bypass candidate
for the egress decision, so a head landing behind buffered flits of its VC was
not recorded. Both tests then failed at the number check (``state_drain_ingress``
recorded 2, 4 and 5, ``state_drain_unacked`` recorded 0, 1, 2 and 4) although
every frame was delivered in order. A scratch build of the probe that also
printed ``arrival_head`` found it low for exactly the missed numbers, and for
901 of the 7,864 heads landed at all ports in ``state_drain_unacked``. With
the probe on the link both tests record every number, and the ordered
overtake tests record the same three heads at the same cycles.

Deep drain
----------

The ``drain_deep`` test holds many packets from one source unacknowledged at
one destination and reads bit ``d`` of ``DRAINED`` as the count falls one
packet at a time. The flow runs between opposite corners of the mesh
(6 hops), ``STALL_LIMIT`` is 0 so that the stopped sink never enters discard,
and no other traffic runs. The corner pair is drawn from the seed.

Each stage stops the sink and sends a burst of one-beat frames in the four
classes in turn, back to back. A one-beat packet costs 2 pages, and the source
holds at most its share and the pool, 86 pages, so 43 packets are held in the
store, and up to 5 more can be read ahead into the output stage and
acknowledged. The first three stages send ``5 + k`` frames for ``k`` of 10,
25 and 40. The last stage sends frames until the source has accepted none for
1,500 cycles, and the source must have sent 43 to 48 packets.

The packets sent are the sum of ``OPEN_SENT`` and ``ORDERED_SENT`` of the
source. A packet is acknowledged when it is read from the store, so the
checks are:

* While the packets sent less the frames delivered exceed 5, at least one
  packet is unacknowledged, and every read must give 0.
* Once every frame has been delivered, the bit must read 1 within 2,000
  cycles.

The bit is read 8 times at full depth. The sink then takes one frame at a time
(one cycle of TREADY until a frame is taken), and 100 cycles after each frame
the bit is read and checked, until at most 5 frames are undelivered. The sink
then runs at full rate and the bit must read 1 after the last frame. Every
frame must be delivered in order, and the counters and ``IRQ_STATUS`` are
checked at the end as in the other top-level tests.

``drain_deep_output_stage`` and ``drain_deep_relaxed`` run the same stages
with ``+extra=5`` and ``+extra=8``, which allow that many more packets to be
acknowledged before a read of 1 fails. They are weaker than the rule above.

The results of the previous protocol, under which appended packets were
acknowledged and 64 descriptors bounded the count, no longer apply, and the
tests have not run against the held-space design.

Damage beside a pending write-back
----------------------------------

The fault hook damages a copy only as its word is written, and a write of the
word cancels its pending write-back, so ``state_writeback_lost`` damages
stored copies in place through a probe bound to every ``phk_ram_ecc`` of the
tile (``dv/top/phk_state_poke.sv``). It works on the table 0 word of one flow
in the acknowledgement RAM of the source. The flow sends an 8-flit packet and
a short one right behind it, which is sent ordered, and the source then sends
one one-flit frame to each of its 63 other flows, so heads write that RAM in
nearly every cycle. One copy of the word is damaged (two bits) in the cycle
after the second packet's head writes it. The acknowledgement of the first
packet finds that copy, its write-back waits behind the heads, and the other
copy is damaged in the first cycle in which the write-back is seen waiting.
The acknowledgement of the second packet then reads the word.

The test fails when no read of the word comes while the write-back waits with
both copies damaged, because the case was then not exercised. Otherwise the
flow must not be fenced: two more packets of it must be delivered, every
packet must arrive in order, ``ECC_UNCORRECTED`` of the source must count two,
one for each damaged copy, ``IRQ_STATUS`` must hold ``ECC_DOUBLE`` only and
``ERR_LOG0`` must hold ``ECC_DOUBLE`` with place 7 and table 0.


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

Ordered packets across a discard period
---------------------------------------

The ``ordered_overtake`` tests make an ordered packet reach its destination
ahead of its open predecessor and wait there while the port goes through one
discard period. Source (1,1) sends a 16-flit open packet of class 3 to port
(2,2), and ``CLASS_WEIGHT`` gives class 3 weight 0. Two floods of 64-flit
frames in classes 0 to 2 run with ``xy_only`` set, each from two sources
through one link, so that the link is requested in every cycle: from (0,1)
to (3,1) and from (2,1) to (3,0) through the east output of (2,1), and from
(0,2) to (3,2) and from (1,2) to (3,3) through the east output of (1,2). Each
source is the only one sending to its port and holds space there for
several frames, so neither flood stops for acknowledgements. The open head
is sent once the two ports of each flood have taken at least 380 beats
together in 400 cycles. ``xy_only`` is cleared only while the open head is routed. The backlog of the row 1 flood
fills the class 0 to 2 VCs of the input of (2,1) behind the east link of
(1,1), so the open head finds fewer free credits east, turns north and waits
at the east output of (1,2). The row 1 flood then ends, and the second packet
of the flow, 4 flits, is sent ordered on the escape path east and north round
the held one. A 32-flit frame from (2,3) is held at the stopped sink until
the port enters discard with ``STALL_LIMIT`` at 300. The sink is started
again, and 300 cycles after the closing beat the row 2 flood stops and the
weights return to their reset values, which releases the open packet.

============================  ==================================================
Test                          Ordered packet
============================  ==================================================
``ordered_overtake_discard``  sent after discard entry, 400 cycles before the
                              sink is started again
``ordered_overtake_slot``     sent 400 cycles before the sink is stopped
============================  ==================================================

Both packets must be delivered, the ordered one after its predecessor. The
test fails as not exercising the case when the open packet passes the flood
before its release or is retired, when the ordered packet was not sent with
the margin above, when the source counts other than one open and one ordered
packet with no request or wait, or when the port counts other than one stall
event. The 400 cycles are many times the zero-load latency of the ordered
packet's two hops.

The ports do not show which way a packet went, so a probe bound to every
egress landing unit (``dv/top/phk_landing_probe.sv``) records the source,
class, sequence number and mode of each head that lands there. When the flood
stops, the ordered head must have landed at the port and the open head must
not. At the end the open head must have landed after the ordered one,
carrying the sequence number before it, and exactly three heads must have
landed at the port. An egress that retires a waiting packet at discard entry,
or appends it before its predecessor, fails the delivery checks.

The route of the open head depends on the credit counts that the row 1 flood
leaves at (1,1), which the specification states only as a preference. With
288-flit flood frames each source waited for an acknowledgement between
frames, and with two sources sharing one destination pool the backlog did
not reliably reach (1,1), so in both cases the open head went east and
landed before its release. With one destination per source both tests pass.
In ``ordered_overtake_discard`` the ordered head landed at about cycle 3,863
and the open head at about 4,573, after its release at 4,555, and in
``ordered_overtake_slot`` at about 3,999 and 5,115 (release at 5,103). Each
run took about 10 s.

Progress bound under a hot spot
-------------------------------

The ``bound_hotspot`` test has every port except port 0 send 288-flit frames
of full beats to port 0, with a frame always waiting at each driver. The sinks
hold TREADY high and the sources present every beat at once, so ``R`` is 1.
The warm-up lasts one fair round of ``(NODES - 1) * 288`` cycles (4,320 in the
4x4 build, 18,144 in the 8x8 build) and the window three rounds. The sources
then stop, the fabric drains and the counters are checked. The progress
watchdog holds every packet to its bound throughout. Each source's delivered
frames over the window are printed against their mean, with the longest wait
from the first beat in to the last beat out and the packet that came closest
to its bound.

===========================  ==========  ====  ===========================================
Test                         Bench       Seed  Classes
===========================  ==========  ====  ===========================================
``bound_hotspot``            top         31    class 1
``bound_hotspot_mixed``      top         32    each frame's class drawn from the four
``bound_hotspot8``           8x8         31    class 1
``bound_hotspot_mixed8``     8x8         32    each frame's class drawn from the four
===========================  ==========  ====  ===========================================

The spread is printed and not judged, because the specification sets no
share for a hot spot. The 4x4 tests run in ``make test`` and the 8x8 tests in
``make test8``.

Each test was run once with the arguments of its line, on the previous RTL
with the 9-bit birth epoch, the 4x4 tests through ``dv/run_tests.py`` and the 8x8 tests
as in ``make test8``. Every packet met its bound. In both mixed runs and in
the 8x8 class 1 run at least one source delivered no frame in the window,
and the longest 8x8 waits reached about five fair rounds, which is the
unordered service of design review row R6-1. The bound, at 5.33 times the
flits ahead, still covers these waits.

.. list-table::
   :header-rows: 1
   :widths: 22 8 9 8 53

   * - Test
     - Result
     - Cycles
     - Wall
     - Figures
   * - ``bound_hotspot``
     - pass
     - 23,900
     - 28 s
     - 75 packets, port 0 at 1.000 flit per cycle, every source 3.00 frames
       in the window, longest wait 4,446 cycles, closest packet at 0.127 of
       its bound of 34,974 cycles (4,320 flits ahead)
   * - ``bound_hotspot_mixed``
     - pass
     - 23,800
     - 26 s
     - 73 packets, port 0 at 0.975, sources 0.000 to 2.281 of a mean of 2.92
       frames, longest wait 15,087 cycles, closest packet at 0.431 of its
       bound
   * - ``bound_hotspot8``
     - pass
     - 98,600
     - 979 s
     - 312 packets, port 0 at 0.988, sources 0.000 to 3.435 of a mean of
       2.97 frames, longest wait 91,018 cycles, closest packet at 0.475 of its
       bound of 131,766 cycles (21,600 flits ahead)
   * - ``bound_hotspot_mixed8``
     - pass
     - 98,700
     - 955 s
     - 309 packets, port 0 at 0.975, sources 0.000 to 3.419 of a mean of
       2.92 frames, longest wait 88,743 cycles, closest packet at 0.429 of its
       bound of 147,118 cycles (24,768 flits ahead)

The same four lines were run on the RTL with the fix of design review row
R6-1 (the 12-bit birth epoch and the 11-bit level), before the router
interfaces and the state table changes were added, and all passed. The 4x4 class
1 run printed the same figures as above, and the 4x4 mixed run gave 0.341 to
2.043 of the mean with a longest wait of 11,251 cycles. In the 8x8 build the
class 1 run gave 0.670 to 1.340 of the mean (2 to 4 frames per source),
a longest wait of 29,629 cycles and a closest packet at 0.227 of its bound.
The mixed run gave 0.345 to 2.413, a longest wait of 40,930 cycles and a
closest packet at 0.322. That wait, from the first beat in to the last beat out,
is longer than the 32,752 cycles at which the level saturates. With four
classes mixed, classes 1 to 3 each receive 0.1875 flit per cycle of the port,
so their fair waits are longer than the 18,144 cycles of one class. The ports
do not show how much of the wait was spent at admission, where the level is
not used.

On the present RTL the 4x4 lines gave the figures below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Figures
   * - ``bound_hotspot``
     - 65 packets, port 0 at 0.844 flit per cycle in the window, sources
       0.790 to 1.185 of the mean, longest wait 5,159 cycles, closest packet
       at 0.124 of its bound of 41,357 cycles
   * - ``bound_hotspot_mixed``
     - 66 packets, port 0 at 0.848, sources 0.393 to 2.026 of the mean,
       longest wait 12,585 cycles, closest packet at 0.260 of its bound of
       48,099 cycles
   * - ``bound_hotspot_long``
     - 141 packets, port 0 at 0.843, sources 0.923 to 1.055 of the mean,
       longest wait 5,159 cycles, closest packet at 0.120 of its bound of
       42,901 cycles

The two 8x8 lines were run again, one at a time, on the RTL with the router
interfaces and the state table changes merged, with the binary of ``make
test8``. Both passed and printed the same figures as on the earlier RTL. The
cycle counts are read from the finish time, to the nearest hundred.

.. list-table::
   :header-rows: 1
   :widths: 22 8 9 8 53

   * - Test
     - Result
     - Cycles
     - Wall
     - Figures
   * - ``bound_hotspot8``
     - pass
     - 98,700
     - 450 s
     - 314 packets, port 0 at 0.995, sources 0.670 to 1.340 of a mean of
       2.98 frames, longest wait 29,629 cycles, closest packet at 0.227 of its
       bound of 130,302 cycles (18,720 flits ahead)
   * - ``bound_hotspot_mixed8``
     - pass
     - 98,700
     - 928 s
     - 308 packets, port 0 at 0.967, sources 0.345 to 2.413 of a mean of
       2.90 frames, longest wait 40,930 cycles, closest packet at 0.322 of its
       bound of 113,318 cycles (18,720 flits ahead)

Planted faults against the progress bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The progress watchdog was run against deliberate faults to show that it can
fail. ``dv/top/bound_fault.sh`` copies the tracked sources to a folder under
``build``, changes one RTL line in the copy, builds the 4x4 bench from it and
runs ``bound_hotspot`` and ``bound_hotspot_mixed``. The script passes only if
both tests fail with the bound message. These faults are test bugs applied to
copies and are never present in the product RTL. Port 0 of the 4x4 build is at
the mesh corner, and frames from nodes 1 to 3 can reach it only through the
east input of its router.

.. list-table::
   :header-rows: 1
   :widths: 20 28 26 26

   * - Fault
     - Change in the copy
     - ``bound_hotspot``
     - ``bound_hotspot_mixed``
   * - ``starve_east``
     - the switch allocator drops every request of the east input for the
       local output
     - fails near cycle 33,500, frame 1 of node 1 (bound 33,438 cycles,
       4,032 flits ahead)
     - fails near cycle 26,400, frame 1 of node 2 in class 0 (bound 26,320
       cycles)
   * - ``skip_source_egress``
     - the egress decision never selects a head from node 1
     - fails near cycle 35,300, frame 2 of node 1 (bound 34,974 cycles)
     - fails near cycle 26,800, frame 2 of node 1 in class 0 (bound 26,312
       cycles)
   * - ``starve_east_while_busy``
     - the switch allocator drops the east requests for the local output
       only while another input requests it
     - passes, no frame from node 1 in the window, longest wait 21,404
       cycles at 0.605 of its bound
     - passes, sources at 0.350 to 3.151 of the mean, longest wait 15,401
       cycles at 0.439 of its bound

Every caught fault failed in the watchdog scan with the message "not delivered
within its bound", before the idle watchdog (20,000 cycles without a transfer)
or the global watchdog could stop the run. The late-delivery message was not
reached by these faults.

The conditional starvation escapes because the hot spot ends before the bound
does. The sources stop 17,280 cycles into the test, after a warm-up of one fair
round and a window of three, and the starved frame of node 1 is then delivered
in the drain, 21,404 cycles after its first beat. Its bound of 33,438 cycles is
5.33 times the 4,032 flits ahead plus the constant terms, which is about 7.7
fair rounds, while a fair port serves those flits in 4,032 cycles. The checker
follows the specification, so a packet held back for less than its own bound
cannot fail any test. The same binaries were run with the window raised to nine
rounds (``+window=38880``). The fault copy then failed on the bound in both
tests (class 1 with frame 1 of node 1 near cycle 33,500, mixed with frame 3 of
node 3 in class 2, bound 38,062 cycles from cycle 7,992), and the product
passed both, with longest waits of 4,721 and 13,655 cycles and closest packets
at 0.127 and 0.389 of their bounds. ``bound_hotspot_long`` runs the class 1
line with the nine-round window in ``make test``, so that a starvation that
lasts only while the hot spot is loaded fails there. The fault script was not
run against that line.

Age order under a slow class
----------------------------

The ``bound_weighted`` test holds one slow class at port 0 of the 4x4 build
for longer than the zero band. Ports 0 to 3 send 288-flit class 0 frames to
port 0, and the other 12 sources send 288-flit frames of the slow class, with
a frame always waiting at each driver. ``C0_RATE`` is 192, the class weights
are 16 for class 0 and 1 for the slow class, and ``CTRL.xy_only`` is set. The
sources stop after a window of 120,000 cycles (``+window``) and the fabric
drains. The progress watchdog holds every packet to its bound.

A source presents its next frame only when the last beat of the current one
has been taken, and a 288-flit frame waiting at a loaded port keeps its tail
at the ingress until the egress admits it. A source therefore keeps one class
waiting at a time, so the slow class and class 0 have their own sources. With
the reset weights the slow class would receive 0.125 of the port against class
0 and its fair round would be 27,648 cycles, which is why its weight is 1.

The order check uses XY routes, on which a source whose path crosses the
source router of ``P`` shares every later router of ``P``. A packet ``Q`` is
counted against ``P`` when both are of the slow class, their sources differ,
the path of ``Q`` crosses the source router of ``P``, the first beat of ``Q``
was presented at least one age window (``16 + 32*D`` cycles, 208 in the 4x4
build) after the first beat of ``P`` was taken, and ``Q`` leaves port 0 first.
The count must not exceed ``2*I + H``, where ``I`` is the number of inputs of
the source router of ``P`` that carry such packets (1 or 2) and ``H`` is the
hop count of ``P``.

The rule follows from the arbitration with the level kept at later routers
(design review row R7-1). The head of ``Q`` reaches the source router of ``P``
after the head of ``P`` is at its front, and at every shared router ``Q``
ranks below ``P`` while both levels are below 2047 (condition 1 of the
progress bound) and below ``P`` when only ``P`` holds 2047. At level 2047 the
round robin lets every other competing VC front win at most once while ``P``
waits at a front. At the source router of ``P`` these are the two class VCs
of each input that carries such packets, and at each later router the other
class VC of the input ``P`` arrived on. The egress takes the heads of one
class in the order they landed. The rule needs the head of ``P`` to wait at a
VC front. In this hot spot no packet waits at admission, because a source
presents a frame only after its previous one was admitted, and a head can
follow another packet into a VC only after that packet's tail was sent, which
for a waiting 288-flit packet happens after it is admitted into the store.

The test also fails when no packet of the slow class waited more than 63,472
cycles plus 32 per hop from the first beat presented to the first beat out.
It prints every packet of the slow class with its wait, the later packets
from any source that left before it and the count of the rule.

===========================  ====  ==========  =============================================
Test                         Seed  Slow class  Other settings
===========================  ====  ==========  =============================================
``bound_weighted``           33    1
``bound_weighted_class3``    35    3
``bound_weighted_held``      34    1           ``+held_sources=4``, see below
===========================  ====  ==========  =============================================

The three lines are in ``make test`` and took about 100 s each. Each was run
once through ``dv/run_tests.py`` or with the binary it built and the
arguments of the line, on the present RTL and on a local merge of it with the
change for row R7-1 (the stand-in birth that keeps level 2047 at later
routers). The merge was not committed. ``bound_weighted`` and
``bound_weighted_held`` were run again on the change after its input unit was
reworked, and printed the same figures.

.. list-table::
   :header-rows: 1
   :widths: 22 12 7 7 52

   * - Test
     - RTL
     - Result
     - Wall
     - Figures
   * - ``bound_weighted``
     - present
     - pass
     - 101 s
     - 26 class 1 packets, 11 past the zero band, longest wait 122,840
       cycles, at most 1 counted packet (4 to 7 allowed), closest packet at
       0.171 of its bound
   * - ``bound_weighted``
     - change
     - pass
     - 99 s
     - 26 class 1 packets, 10 past the zero band, longest wait 122,839
       cycles, no counted packet, closest packet at 0.171 of its bound
   * - ``bound_weighted_class3``
     - present
     - pass
     - 101 s
     - the figures of ``bound_weighted`` in class 3, because every frame has
       288 full beats and the seed changes only the data
   * - ``bound_weighted_class3``
     - change
     - pass
     - 97 s
     - the figures of ``bound_weighted`` with the change, in class 3
   * - ``bound_weighted_held``
     - present
     - pass
     - 99 s
     - 37 class 1 packets, 19 past the zero band, first beat of ``P`` held
       121,911 cycles, ``P`` out 2,074 cycles after its first beat in, bound
       540,152 cycles (2,358 flits ahead)
   * - ``bound_weighted_held``
     - change
     - pass
     - 98 s
     - 37 class 1 packets, 20 past the zero band, first beat of ``P`` held
       121,919 cycles, ``P`` out 2,064 cycles after its first beat in, same
       bound

Both builds pass, so the test cannot tell the present RTL from the change.
The waits pass the zero band, but the progress bound is far too loose to
notice the difference. ``K`` is ``W / w_c * 256 / 64``, which is 100 with
these weights because ``W`` includes the weights of the idle classes, so the
bound of a packet of the slow class is at least 217,600 cycles even with no
packet ahead. The order rule finds at most one counted packet, because the
longest waits are those of the sources at the far end of each row, which have
no source upstream on their paths. The first frames of nodes 15 and 11 leave
only after the sources stop, on both builds, behind 9 and 8 later packets from
sources between them and port 0. The specification allows this while the old
head is still upstream. An earlier build of the test with a window of 200,000
cycles showed the same (201,489 and 192,839 cycles for those two frames, and
201,767 and 173,821 with the change, behind 13 and 10 later packets). Almost
every head of this hot spot has waited more than 32,752 cycles, so the heads
tie at 2047 on both builds. On the present RTL a head that hops past the zero
band reads 0 and ranks below the heads at 2047, and with the change it ties
with them, which makes little difference to the port order here.

Held at the source
~~~~~~~~~~~~~~~~~~

The ``bound_weighted_held`` line covers design review row R7-3. Sources 12 to
15 do not take part in the hot spot, and ``STALL_LIMIT`` is 0. Before the hot
spot starts, the sink of port 2 is stopped and node 1 sends it a 48-flit
packet and a 288-flit packet, which take its standing share and 72 of the 74
pages of its pool. Each of sources 12 to 15 then sends to port 2 a 48-flit
packet, which fills its share there, and a packet of 4 to 7 flits (one length
per source), followed by a 288-flit frame ``P`` to port 0, all of the slow
class. The short packet cannot be covered by the 2 free pages of the pool,
and no acknowledgement comes from the stopped port, so it waits at admission
with TREADY low (see the known limitation of a stopped port). When that
packet fits in the ingress queue, ``P`` is presented and its first beat is
held until the sink of port 2 is started again, 72,000 cycles after the
frames were handed over (``+held_cycles``). The depth of the queue is not
visible from the ports, so the lengths are swept. The test fails unless the
first beat of one ``P`` is held for more than 63,472 cycles. The watchdog then
holds ``P`` to its bound from the cycle its first beat is taken, with every
packet to port 0 not yet delivered or retired counted ahead of it
(condition 3). Only the frames to port 0 enter the figures of the slow class.

The first beat was held with the 5-flit packet (node 13), from cycle 520 to
cycle 72,795, and ``P`` left port 0 18,588 cycles later against a bound of
2,367,718 cycles (20,448 flits ahead). With 4 flits the first beat of ``P``
was taken at once, and with 6 or 7 flits the short packet held the stream,
so ``P`` was presented only when the wait ended. The run delivered 389 frames,
31 of them of the slow class to port 0, 5 past the zero band, in 188 s.

Flow reset, reset, fair share and port rate cases
-------------------------------------------------

These top-level tests run on the 4x4 build with the frames, sinks and
register writes given below. Each expected outcome is taken from the
interface specification, and every test fails with a message naming the
frame, cycle or counter that differs.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Setup and check
   * - ``flow_reset_unfenced_seed1`` to ``_seed4``
     - Every sink raises TREADY at random, at least once in every three
       cycles. Source ``s`` sends frames of 1 to 40 flits at load 0.7 to port
       ``d``, three in four of class ``c`` and the rest of class ``c + 1``
       modulo 4, and every other source sends frames of 1 to 60 flits at load
       0.25 to uniform destinations in uniform classes. ``FLOW_RESET`` names
       ``(s, d, c)`` 600 to 900 cycles after the start and three more times,
       150 to 250 cycles apart, and ``FLOW_FENCE`` is never written. The
       first write must be taken, and a later one may be refused. Seed 1
       takes ``s`` = 11, ``d`` = 14 and ``c`` = 3, and the others draw them.
       From the first write the scoreboard accepts any delivery of the reset
       flow, in any order and more than once, and frees its undelivered
       frames. Every other flow, ``(s, d, c + 1)`` included, must deliver
       every frame once and in order within the progress bound, and every
       frame of ``(s, d, c + 1)`` accepted after the last reset must arrive. A
       head not yet sent waits for the packets of its source sent before it,
       or for the grant of its request. A beat presented at port ``s`` and not
       taken must be taken within ``8 * D + 256`` cycles of the latest
       delivery, or bound when not delivered, of the packets accepted from
       ``s`` before the wait began whose heads the admission probe has seen,
       or within that allowance alone when there are none, or else within a
       grant allowance of the latest delivery or bound of any packet to the
       destination of the waiting head. The grant allowance is
       ``NODES * (2 * NODES + 4 * M + 8)`` with ``M`` taken as
       ``2 * (128 + NODES) + 4 * D``: once no packet to that destination is
       in the fabric, each chosen request there is granted after its
       RECALLs and returns, and at most ``NODES - 1`` are chosen before the
       head's own. The allowance is about 20,600 cycles in the 4x4 build, so
       the check mainly finds a head that never leaves once the other
       sources have stopped. The bound of a
       frame of the reset flow is kept for this check only. Counters are checked per node except
       those that depend on the reset flow (the mode counters of ``s`` and
       the total of counters 13 to 15), and ``PROTOCOL`` and ``EGRESS_DROP``
       may be set.
   * - ``reset_one_edge``
     - Every source saturates with frames of 1 to 6 flits for 500 cycles
       after ``GAP_LIMIT`` and ``STALL_LIMIT`` are written, and ``rst_n`` is
       then low for exactly one rising edge, counted at the pins. During
       reset every TREADY, TVALID, ``pready``, ``pslverr`` and ``irq`` must be
       low. In the first cycle after reset every ingress must take a beat, a
       read of ``GAP_LIMIT`` must complete without wait states with its reset
       value, ``STALL_LIMIT`` must read its reset value, and the counters and
       status must match a model reset with the fabric. Every source then
       saturates for 500 cycles more, and every frame must be delivered.
   * - ``fair_change_grow``, ``fair_change_grow_period``,
       ``fair_change_shrink``, ``fair_change_period``
     - Every source saturates with class 1 frames of 1 to 4 flits under the
       first ``FAIR`` value for 200 cycles, the second is written, and the
       sources run for 800 cycles more: 0x00080FFF then 0x00100FFF,
       0x00080FFF then 0x00400008, 0x00200FFF then 0x001F0FFF, and
       0x00080FFF then 0x00080010. Every head on the admission link is
       replayed against the rule of Source fair share. The write may reach a
       tile in any cycle from its access phase to 8 cycles after it, and a
       head presented before that cycle and sent from it may have entered the
       admission stage under either ``PERIOD``, so the bench tries every
       arrival cycle and every split of the heads between the two periods,
       per source, and passes a source when one of them gives every birth.
       When ``WINDOW`` grows or stays, every head must match exactly. When it
       shrinks, heads sent before the arrival must match the rule under the
       old value, and every head sent from the cycle after it must lead its
       presentation epoch by at most the new ``WINDOW`` on an adaptive VC and
       not at all on an escape VC.
   * - ``disable_count``
     - In each of 90 trials one source sends 24 one-beat frames of 1 to 32
       bytes back to back to another port, whose sink is always ready.
       ``PORT_ENABLE`` clears that port's bit 10 to 30 cycles after the first
       beat is taken and sets it again 30 to 70 cycles later. After the trial
       has been idle for 100 cycles, ``TX_PACKETS`` + ``TX_DISCARDS`` at the
       port must equal ``RX_PACKETS`` at the source, which must equal the
       source's counters 13 to 15, ``TX_PACKETS`` and ``TX_FLITS`` must equal
       the frames and beats seen, and no closing beat may be sent.
       ``PORT_DISABLED`` or ``EGRESS_DROP`` must be set exactly when a packet
       was not delivered, ``DEST_DISABLED`` exactly when a frame was dropped at
       the ingress, and ``ERR_LOG1`` may not exceed the ingress drops plus the
       packets not delivered, because each is one event. At least a quarter
       of the trials must both deliver and discard packets.
   * - ``lone_source``
     - One source sends and every sink is ready: 1,200 flits of class 1 in
       1-flit, then 2-flit, then 4-flit frames to destinations drawn from the
       15 other ports, 1,200 1-flit frames to its own port with a class drawn
       per frame, and 1,200 flits or more in bursts of four frames of 1 to 8
       flits that alternate two classes to one port, alternate two ports in
       one class, or stay in one flow. Each phase prints the flits taken at
       the ingress per cycle from its first beat to its last, and the rate
       delivered, and every phase must take at least 0.90 flit per cycle,
       the threshold of ``stream``.
   * - ``stopped_sink_row``
     - In one mesh row with ports A, B, C and D at x = 0 to 3, and
       ``STALL_LIMIT`` 4096, A sends 20-flit class 1 frames back to back to D
       and B sends class 1 frames of 1 to 8 flits at load 0.5 to C, with
       every sink ready. After 2,500 cycles the sink of D holds TREADY low
       until D enters discard, then drains again. The largest gap between
       deliveries from B at C during the stall may exceed the largest in the
       2,000 cycles before it by at most 40 cycles, two of A's packets on
       the link from B to C, and the rate delivered may fall by at most a
       tenth, for the frame lengths drawn. The gap of a window runs from its
       start to its end, so a window without a delivery gives its whole
       length.
   * - ``lone_source_classes_seed1``, ``lone_source_classes_seed2``
     - One source sends and every sink is ready. After 320 cycles without a
       transfer at any port, so that no packet of any flow is outstanding, it
       sends 1,200 1-flit frames of full beats back to back, each
       to a destination drawn from the 15 other ports in a class drawn from 0
       to 3 (60 flows). After another 320 idle cycles it sends 600 2-flit
       frames in the same way. Each phase prints its rate at the ingress and
       the packets of the source sent open and ordered, its requests and the
       packets that waited at admission, read from its counters. Every phase must
       take at least 0.90 flit per cycle, the threshold of ``lone_source``.
       The tests run sources 1 and 8.
   * - ``stopped_sink_unlimited_seed1`` to ``_seed4``
     - ``STALL_LIMIT`` is 0 and ``FAIR`` 0x00400004. The sink of port 0
       holds TREADY low throughout, so the port never enters discard. Ports
       1, 4 and 5 each send 14 class 1 frames of 20 to 60 flits to port 0,
       and at cycle 2,500 of the test port 15 sends a 30-flit class 1 frame
       and a 3-flit class 2 frame to it. From then on until cycle 50,000, every 150 to 250
       cycles, a frame of 1 to 12 flits goes from a port drawn from 2, 3 and
       6 to 13 to a port drawn from 1 to 15, in a class drawn from 0 to 3.
       Every other sink is ready. Frames to port 0 are free. Every other
       frame must be delivered once and in order, with its last beat taken
       within ``3*H + 8 + (n - 1) + 300`` cycles of being handed to its
       driver: the zero-load head latency of the interface specification,
       the other ``n - 1`` beats at one per cycle, and a margin of twice the
       shortest spacing, so that a frame can wait behind the whole of the
       previous one. A frame held for a few hundred cycles more than in an
       idle fabric therefore fails. After the first late frame the run goes
       on for 6,000 cycles, ahead of the progress watchdog, and then reports
       each late frame as delivered after its delay or still held. Port 0
       must count no stall event.

Every test of this section passes on the present RTL. The lone source rates
taken at the ingress are given below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Rate per phase, flit per cycle
   * - ``lone_source_seed1`` (source 0)
     - 0.984, 1.000 and 1.000 with 1-, 2- and 4-flit frames to uniform
       destinations, 0.966 to its own port, 1.000 in each burst phase
   * - ``lone_source_seed2`` (source 13)
     - 0.992, 1.000 and 1.000 to uniform destinations, 0.966 to its own
       port, 1.000 in each burst phase
   * - ``lone_source_classes_seed1`` (source 1)
     - 0.988 with 1-flit and 1.000 with 2-flit frames
   * - ``lone_source_classes_seed2`` (source 8)
     - 0.986 with 1-flit and 1.000 with 2-flit frames

The four ``stopped_sink_unlimited`` seeds deliver every frame between other
ports with a worst delay of 41 to 44 cycles, the closest frame 278 cycles
inside its limit.

Flow epoch and reset guard
--------------------------

These tests cover the flow epoch and the reset guard (design review rows E-1
to E-10). The egress tests run in both builds, the ``_mesh8`` name being the
8x8 one. A ``FLOW_RESET`` written without the fence leaves the outcome of the
reset flow free, so the scoreboard accepts any delivery of that flow from the
first write on, and every other flow must deliver every frame once and in
order.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Bench
     - Setup and check
   * - ``epoch``, ``epoch_seed2``
     - admit
     - The link monitor checks the epoch of every head against the model.
       Heads are sent before and after one and two resets of a flow, and a
       head is decided in the cycle in which a reset of its flow takes effect.
       That head must keep the number and epoch from before the reset, and
       the next head must start the new numbering in the new epoch.
   * - ``duplicate_number``, ``duplicate_number_mesh8``
     - egress
     - After a reset without the fence an old packet numbered 1 waits beside
       the new packet numbered 1, carrying the epoch of the new numbering as
       after two resets, while the new packet 0 is held. Only one of the two
       may be appended, no write may move the expected number of the flow
       back, and the new packet 3 must be delivered. The flow is then reset
       by the procedure of Flow reset and must run as after power-up.
   * - ``duplicate_number_control``, ``duplicate_number_control_mesh8``
     - egress
     - As ``duplicate_number``, with the old packet numbered 40 so that it
       never becomes expected. This is the control case of the test.
   * - ``stale_head``, ``stale_head_mesh8``
     - egress
     - Packets sent before a reset without the fence land after it, one with
       the number that the new numbering expects and one ahead of it. Both
       must be retired at their decision with their acknowledgement and
       ``PROTOCOL``, and the new packets, some held so that later ones wait,
       must be delivered in order.
   * - ``stale_beside_promotion``, ``stale_beside_promotion_mesh8``
     - egress
     - A stale head lands beside the new packet 0 of its flow while the new
       packets 1 to 3 wait, so that it is decided during their promotions, at
       offsets from two cycles ahead to five behind. Its number is one of the
       waiting ones, the expected one or one ahead. It must be retired, and
       the new packets delivered in order.
   * - ``reset_at_decision``, ``reset_at_decision_mesh8``
     - egress
     - A reset without the fence takes effect in the decision cycle of a head
       of the flow. The head is judged by the epoch and numbering from before
       the reset, so the head in sequence is delivered, and the flow then
       starts again from number 0.
   * - ``reset_before_decision``, ``reset_before_decision_mesh8``
     - egress
     - As ``reset_at_decision`` with the reset one cycle before the decision,
       so the head is stale and must be retired with ``PROTOCOL``.
   * - ``guard``
     - csr
     - A first reset of a pair is taken with the flag clear. While the tile
       model holds the pair settling and not drained, a reset of any class of
       that pair is refused with ``pslverr``, and a reset of the other
       destination is taken. The flag clears once the pair reads drained,
       and once every flag of the source has cleared a poll drops the
       pending source, after which resets take no wait states. Of three
       back-to-back resets of a drained pair the first is taken and the
       others refused. A source or destination not below ``NODES`` is taken
       and sets nothing, and a byte-lane write is guarded for the flow that
       the register names after the merge. A refused write must leave
       ``FLOW_RESET`` unchanged and send no command to the tiles.
   * - ``guard_random_seed1``, ``guard_random_seed2``
     - csr
     - Resets of a few pairs among counter and ``DRAINED`` reads, while the
       drain status of the pairs changes between transfers. A reset must be
       refused exactly when its guard read found the flag set and the pair
       not drained.
   * - ``unfenced_stopped_sink_seed1`` to ``_seed8``
     - top, 4x4
     - With ``STALL_LIMIT`` 0 sink ``d`` is stopped while port ``s`` sends
       1,100 flits of class ``c`` to it in frames of 8 to 24 flits, and
       ``FLOW_RESET`` names ``(s, d, c)`` without the fence 2,500 cycles
       after the first frame is taken. Port ``s`` then sends six more frames
       of the flow and twelve frames to other ports, and the sink runs again
       60 cycles later. The other ports keep up a light load to every port
       but ``d``. Every frame from ``s`` to other ports must be delivered,
       and no port may hold TREADY low with a beat presented for more than
       20,000 cycles. Seed 1 takes ``s`` = 5, ``d`` = 7 and ``c`` = 0, and
       the other seeds name their own flows.
   * - ``unfenced_load_seed1`` to ``_seed6``
     - top, 4x4
     - Port 2 sends to port 1 at load 0.7, three frames in four of class 0
       and the rest of class 1, and every other port sends at
       0.25 to uniform destinations. ``FLOW_RESET`` names ``(2, 1, 0)`` four
       times without the fence, 150 to 250 cycles apart, and a write after
       the first may be refused. Every frame of class 1 accepted
       after the last reset must be delivered, and the TREADY limit is that
       of ``unfenced_stopped_sink``.
   * - ``unfenced_stale``
     - top, 4x4
     - Port 0 sends to the farthest port in class 0. ``FLOW_RESET`` is
       written without the fence as soon as the 288-flit head numbered 3 of
       the flow is sent, and the attempt is repeated, up to
       eight times, until that packet lands more than 8 cycles after the
       access ends. The packet must be retired with ``PROTOCOL`` within 64
       cycles of landing, ``ERR_LOG0`` must name it, and ``TX_DISCARDS`` of
       the destination must rise by one. The new numbering then sends two
       packets, which must be delivered, and a 288-flit head of another
       source to the same port, which needs the pages of the retired packet,
       must be delivered beside light traffic of the side flows.
   * - ``flow_reset_guard_seed1`` to ``_seed3``
     - top, 4x4
     - The traffic and resets of ``unfenced_load``. The first write must be
       taken. A later write must be
       refused when a packet of the pair was outstanding at the source from
       the last taken write until its own access, and taken when the pair had
       drained in between, as the probes of sent heads and acknowledgements
       at the source show. Other flows, the TREADY limit and the counters are
       checked as in the unfenced reset tests, and the procedure of Flow
       reset must then be taken.

Row E-8 (a lost expected-number word at a stale head) has no test, because no
bench case meets a lost word at a stale head.

8x8 bench
---------

The 8x8 bench (``dv/top8``) runs the top-level testbench with ``MESH_X`` and
``MESH_Y`` set to 8. ``make test8`` builds it once and runs every test in
``dv/top8/tests.txt``. ``make test`` builds it without coverage and runs
``smoke8`` only. The 4x4 bench (``dv/top``) is built the same way, with its
own ``tile.f`` and ``fabric.f``, and its tile library is built with coverage.
Verilator 5.052 instruments a ``--lib-create`` library, and its points go
into the coverage file of the simulation, but the generated wrapper deletes
the tile models before that file is written, so the wrapper script leaves
them allocated. ``top/reset_config`` reads the configuration register of each
tile through a probe bound into the library (``dv/top/phk_tile_probe.sv``),
which reports every change through DPI.

A flat verilation of the 8x8 bench grew past 9 GB and did not finish in 47
minutes, and Verilator 5.052 compiles a parameterised hierarchical block into
the top-level model again instead of calling it. The test runner therefore
builds the tile once as a library (``--lib-create``, file list
``dv/top8/tile.f``) and verilates the fabric and testbench
(``dv/top8/files.f``, which leaves ``phk_node.sv`` out) over the wrapper that
Verilator writes for it. ``dv/top8/tile_wrapper.py`` changes that wrapper in
three ways:

* It gives the wrapper the ``MESH_X`` and ``MESH_Y`` parameters of the fabric,
  and the build fails if they differ from the library's.
* It passes the tile inputs once at each rising edge. The generated wrapper
  evaluated a tile on every input change, and since tiles feed each other the
  fabric became one combinational loop (``UNOPTFLAT``) that evaluated every
  tile about nine times a cycle. No tile output depends combinationally on an
  input, and ``rst_n`` still keeps an update of its own.
  ``latency8`` and the two maps of ``fairness8`` print the same figures, cycle
  for cycle, before and after the change. CPU time of ``latency8`` fell from
  148 s to 117 s on the loaded machine. Most of the remaining time is spent in
  the clocked logic of the tile models.
* It removes the module name that the library puts at the top of every
  ``%m``, so that paths inside a tile read as in a flat build
  (``gen_node[27].u_node.u_router...`` rather than
  ``gen_node[27].u_node.phk_node.u_router...``). Fault targets are written
  against the flat paths.

The build takes 4.5 to 6.5 minutes on the shared machine and under 2 GB. The bench
simulates between about 25 and 150 cycles per second, depending on the
traffic and on the load of the shared machine, so ``make test8`` allows each
test an hour.

``make lint`` checks the 8x8 build with ``-Wall`` in two parts, about 25
seconds together. The tile is verilated once at 8x8 sizes as the same kind of
library, and the fabric is then linted over its wrapper. ``make lint8`` is the
flat check and stays outside CI.

The test ``fault_path`` checks the fault hook in whichever build runs it. It
arms one single-bit fault for the whole path of the local input buffer of node
27 (``gen_node[27].u_node.u_router.gen_input[0].u_input.u_buffer``, node 9 in
the 4x4 build) and one for ``gen_node[2].``, sends a frame through the first
node, and requires that the first fault was applied and the second was not.
The corner-case tests that inject faults into one node write their targets the
same way.

Each source of the performance tests holds an unbounded queue, kept as a
credit of offered flits, and builds a frame when its driver has fewer than two
waiting. Headers are drawn from a generator of the source's own, so two runs
with the same seed offer the same frames, whatever else changes. Lengths are
dealt from shuffled blocks of 1 to 39 flits with full beats. Every length is
then equally likely, and each source averages exactly 20 flits per block, so
only the partial blocks at the two ends of a window move the mean length of a
source. The window of ``fairness8`` holds several hundred frames per source,
which keeps that movement far inside the 15% limit, and the test prints it as
the length sampling spread: the mean length of the frames each source
presented in the window, over the mean of those means. Sinks hold TREADY
high, and accepted throughput counts flits delivered per cycle per node over
the window. Every verdict line names its figure, the limit and pass or fail,
and a window in which no flit is delivered fails.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Traffic and window
     - Pass condition
   * - ``throughput8``
     - Class 1, uniform destinations other than the source. Offered load
       starts at 0.2 and rises by 0.1 without a drain, each step with a
       1,000-cycle warm-up and a 3,000-cycle window, until accepted throughput
       rises by less than 0.01. The last step is at 1.0, with a 10,000-cycle
       window (plusarg ``final_window``). The same loads are run with the
       four classes mixed uniformly and printed beside them.
     - class 1 accepted throughput at offered load 1.0 at least 0.40
   * - ``fairness8``
     - Class 1, uniform, offered load 1.0, 2,000-cycle warm-up and
       40,000-cycle window, once adaptive and once with ``CTRL.xy_only`` set.
       Each source's share is printed as a map of the mesh, and the frames
       per source and the length sampling spread beside each run. The
       arbitration probe prints its counts after each window.
     - every source within 15% of the mean in the adaptive run
   * - ``hotspot_far8``
     - The 63 other sources send 20-flit class 1 frames to port 0 at offered
       load 1.0, 2,000-cycle warm-up and 20,000-cycle window, adaptive and
       with ``CTRL.xy_only``. Fixed lengths are used because a source gets
       only about 16 frames in the window.
     - every source within 15% of the mean in the adaptive run
   * - ``malformed_load8_part1`` to ``_part6``
     - Class 1, uniform, offered load 1.0, in pairs of runs on the seeds 6
       to 53, eight pairs per test. A pair runs once with every frame good
       and once with 10 frames in 1,000 malformed (plusarg ``permille``), the
       fault drawn from the generator's list. Each run starts from a fabric
       reset and offers the same headers, lengths and payload on the same
       cycles after it. 1,500-cycle warm-up and 8,000-cycle window each.
     - scoreboard and status bits pass after each run, and the counters
       after the runs of the first pair of each test. The throughput verdict
       is given by ``dv/top8/malformed_sum.py`` over the logs of all six
       tests (see below).
   * - ``malformed_load8_method``
     - One pair as above with ``+permille=0``, also run in the 4x4 build
       as ``malformed_load_method``.
     - both windows deliver exactly the same good flits from every source
   * - ``latency8``
     - One frame at a time from nodes 0, 63, 7 and one random node to every
       node, covering 0 to 14 hops.
     - every head within ``3*H + 8`` cycles, minimum and maximum printed per
       hop count

One pair of malformed-load runs cannot resolve the target, because good
throughput in one 8,000-cycle window moves by up to about 0.015 of the
all-good rate when 1% of good frames are only sent elsewhere, which is more
than twice the share of the bad frames. Each part test therefore prints one
line per pair, and ``dv/top8/malformed_sum.py`` sums the logs of the six
parts after ``make test8``::

  python3 dv/top8/malformed_sum.py build/sim/top8/malformed_load8_part*.log

The fall is one minus the good flits of the malformed runs over those of the
all-good runs, summed over the pairs, and the share is the port cycles held by
bad frames over all port cycles, summed the same way. The spread of the method
is the standard error of the fall, from the scatter of the pairs about it.
The verdict passes when every part passed, the spread is at most a third of
the share and the fall is at most the share. ``--partial`` also sums the
pairs of unfinished logs and still fails the verdict.

The fall of a single pair scattered by about 0.010 of the all-good rate over
seeds 6 to 11, against shares of 0.005 to 0.007, so 48 pairs are expected to
bring the standard error to about 0.0015. A part of three pairs took 736 s
of CPU time for 81,800 cycles, about 110 cycles per CPU second, which puts a
pair at about 3.5 minutes and the first pair of a test, with its counter
reads, at about 5.5. The six tests therefore need about an hour on three
cores, and each stays within the hour that ``make test8`` allows a test.

Arbitration probe
~~~~~~~~~~~~~~~~~

The 8x8 tile library contains a probe (``dv/top8/phk_arb_probe.sv``) that is
bound into every router. It watches both allocator iterations and reports
each cycle through DPI to ``dv/top8/phk_arb_probe.cpp``, where the counts are
kept per router and input port. The bench clears them when a ``fairness``
window opens and prints them when it closes, as totals per input port, as
maps of the local input port and as one line per router. A contest is an
output port requested by more than one input port in one iteration. The loser
is compared with the winner by the oldest flit of the winner's class that it
held for that output. A head that requests two ports in both iterations can
lose four times in one cycle.

==================  ============================================================
Count               Meaning
==================  ============================================================
won alone           grant with no other input port requesting the output
won older, tie      contested grant, against younger rivals only or against at
                    least one rival of equal level
lost older, tie     contest lost to an older flit or at equal level by round
                    robin
head won, lost      the same for head flits, which take the output VC when they
                    win
accept lost         grant given up by the input port for another grant
head wait           VC-cycles with a head at the front requesting no output,
                    because no candidate output VC is free
body wait           VC-cycles with a body flit at the front requesting nothing,
                    because its output VC has no credit
==================  ============================================================

Both waits also count the cycles in which the first iteration leaves the VC
to the overlapping second iteration. The probe belongs to the testbench.
Nothing in ``rtl/`` refers to it, and the 4x4 bench does not build it.

Results of the 8x8 bench
~~~~~~~~~~~~~~~~~~~~~~~~

The results in this section were measured on the RTL before held destination
space, and none of them is yet measured on the held-space RTL. Only
``smoke8``, which ``make test`` runs, has passed on the present RTL (2 frames
delivered).

Every test of ``dv/top8/tests.txt`` was run once from the bench binary with
the arguments of its line, up to four at a time on the shared machine.
``latency8``, ``throughput8``, ``fairness8`` and ``hotspot_far8`` were run
again with the windows and verdict lines described above, on the RTL with the
admission stage register and the current egress, and their rows give those
runs. The other tests without fault injection ran on the first library build, before the
wrapper passed inputs once per edge and renamed the scopes. ``latency8`` and
``fairness8`` printed the same output on the final build, where ``smoke8``,
``fault_path8`` and ``double_bit_head8`` were also run. ``double_bit_head8`` was run again after the payload counting change, the malformed-load tests after the reset between runs was added, and ``throughput8``, ``fairness8`` and ``hotspot_far8`` with the hop charge, first on a build of a copy of the tree that computed the level as ``age_level(epoch, birth + AGE_HOP)``, equal to the committed form modulo 512, and then all three again on the final RTL. Cycles are simulated
clock cycles, and wall times depend on the load of the machine.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 8 54

   * - Test
     - Result
     - Cycles
     - Wall
     - Figures
   * - ``smoke8``
     - pass
     - 7,600
     - 44 s
     - 2 frames, head latency 48 cycles
   * - ``fault_path8``
     - pass
     - 300
     - 4 s
     - fault applied at the whole buffer path in node 27, none in node 2
   * - ``latency8``
     - pass
     - 17,200
     - 80 s
     - ``3*H + 7`` at every distance from 0 to 14 hops, 256 frames (``3*H + 6``
       before the admission stage register)
   * - ``throughput8``
     - fail
     - 55,400
     - 673 s
     - class 1 accepts 0.323, 0.327 and 0.327 at offered 0.4, 0.5 and 1.0,
       against 0.40. Four classes: 0.381, 0.401 and 0.406. At offered 1.0
       the sources span 0.825 to 1.264 of the mean in class 1 and 0.560 to
       1.677 with four classes. Previous RTL, with a 3,000-cycle window at
       offered 1.0: class 1 0.331, four classes 0.393 (0.344 class 1 before
       the hop charge).
   * - ``fairness8``
     - fail
     - 85,200
     - 939 s
     - adaptive 0.841 to 1.324 of the mean (accepted 0.332), dimension order
       0.877 to 1.178 (accepted 0.331). Length sampling alone gives 0.993 to
       1.007 and 0.993 to 1.006, with 558 to 879 and 579 to 781 frames per
       source. Corner and edge sources take the most (see `Fairness map`_).
       The run with the arbitration probe bound printed the same figures.
       The same seed with the
       earlier 1,500-cycle warm-up and 6,000-cycle window gave adaptive
       0.666 to 1.445 and dimension order 0.817 to 1.215, with 66 to 145
       frames per source and a length sampling spread of 0.944 to 1.051 and
       0.944 to 1.063 (previous RTL: adaptive 0.668 to 1.409, dimension order
       0.814 to 1.256).
   * - ``hotspot_far8``
     - pass
     - 50,200
     - 316 s
     - adaptive 0.882 to 1.071 of the mean, dimension order 0.882 to 1.134,
       port 0 at 1.000 flit per cycle in both. A source delivers 14 to 18
       frames of 20 flits in the window, so one frame moves it by 0.063 of
       the mean. The same seed with a 100,000-cycle window (plusarg
       ``window``) gave adaptive 0.983 to 1.033, and its dimension-order
       half was stopped by the 200,000-cycle watchdog. Previous RTL: adaptive 0.882 to 1.071, dimension order 0.882
       to 1.071, and before the hop charge adaptive 0.882 to 1.386.
   * - ``malformed_load8_part*``
     - pass
     - 81,800 per three pairs
     - 743 to 4,432 s per three pairs
     - seeds 6 to 32, run as nine tests of three pairs each from the same
       bench binary, every one passing. Summed over the 27 pairs, good-packet
       throughput falls by 0.0041 of the all-good rate against a share of
       0.0063, with a spread of 0.0015, so ``malformed_sum.py`` passes. Single
       pairs fall by -0.0134 to 0.0202 against shares of 0.0045 to 0.0075.
       The 48 pairs of the committed test lines have not been run.
   * - ``malformed_load8_method``
     - pass
     - 41,000
     - 900 s
     - both runs deliver 181,124 good flits, no source differs, and every
       counter total is the same. A copy of the test without the reset
       between the runs fails it (75,244 against 75,539 flits in the 4x4
       build, all 16 sources differ).
   * - ``truncated_wormhole8``
     - pass
     - 48,200
     - 534 s
     -
   * - ``hotspot_class0_8``
     - pass
     - 58,300
     - 2,951 s
     - port 10, window of 9,400 flits at 1.000 flit per cycle against an
       allowance ``W + 2L`` of 94 flits. Reset configuration: classes 0 to 3
       receive 4,075, 1,782, 1,758 and 1,785 flits against at most 4,189.8
       and at least 1,668.5. ``C0_RATE`` 96, ``C0_BURST`` 32, weights 2, 8,
       4 and 2: 3,838, 3,187, 1,587 and 788 against at most 4,321.5 and at
       least 2,843.5, 1,374.8 and 640.4
   * - ``double_bit_head8``
     - pass
     -
     - 130 s
     - the four cases of the 4x4 build, each with one error report for the
       fault and, for the head payload, one ``ECC_DOUBLE`` and one
       ``ERROR_DELIVERY`` report
   * - ``store_full_escape8``
     - pass
     - 14,200
     - 136 s
     -
   * - ``disable_in_flight8``
     - pass
     - 31,700
     - 856 s
     -
   * - ``trickle_sink8``
     - pass
     - 27,500
     - 1,065 s
     -
   * - ``two_ackers8``
     - pass
     - 9,800
     - 88 s
     -

Fairness map
~~~~~~~~~~~~

``fairness8`` prints the share of each source over the 40,000-cycle window
as a map, north row first, with the mean at 1.000. The RTL of the table
above gives, with adaptive routing::

  y=7  1.294 1.079 1.096 1.124 1.189 1.085 1.140 1.324
  y=6  1.017 0.854 0.864 0.958 0.948 0.864 0.866 1.073
  y=5  1.045 0.848 0.878 0.922 0.951 0.905 0.883 1.025
  y=4  1.083 0.860 0.929 0.965 1.007 0.896 0.883 1.123
  y=3  1.136 0.900 0.945 0.954 0.980 0.897 0.903 1.118
  y=2  1.109 0.882 0.890 0.942 0.924 0.890 0.881 1.049
  y=1  1.086 0.841 0.860 0.929 0.886 0.874 0.851 1.076
  y=0  1.260 1.083 1.094 1.182 1.159 1.097 1.066 1.280

and with ``CTRL.xy_only`` set::

  y=7  1.108 0.929 0.960 1.041 1.011 1.041 1.006 1.127
  y=6  1.098 0.933 0.910 0.930 0.900 0.936 0.940 1.091
  y=5  1.115 0.948 0.940 0.965 0.965 0.918 0.951 1.118
  y=4  1.148 0.989 0.892 0.996 0.994 0.964 0.923 1.108
  y=3  1.178 0.957 0.960 1.003 1.025 0.972 0.937 1.135
  y=2  1.131 0.969 0.929 0.981 0.950 0.957 0.999 1.122
  y=1  1.074 0.877 0.907 0.970 0.961 0.939 0.934 1.106
  y=0  1.114 1.010 0.960 0.970 0.995 0.946 1.022 1.115

With adaptive routing every edge source is above the mean (1.017 to 1.324),
and the lowest sources sit one step inside the edge (0.841 to 0.958). With
dimension order only the two edge columns stand out (1.074 to 1.178). A
through packet in dimension order never turns from Y back into X, so the
link that leaves an edge column router into the mesh carries the packets of
its own source only. Adaptive routing gives the edge rows a similar, smaller
advantage.

The arbitration probe shows where the difference arises. The wins are taken
at the source router, when a local head acquires its first output VC:

* In a 6,000-cycle window (plusarg ``window``), a local head waits 0.4 to
  8.3 cycles for a free output VC in the edge columns, 7.3 to 14.8 in the
  rest of the edge rows and 14 to 32 inside the edge. With dimension order
  the figures are 0.8 to 7.5, 11.9 to 23.5 and 12 to 28.
* Over 40,000 cycles, the local port of the edge column routers wins 0.70 to
  0.80 of the contests it enters, and that of the central 16 routers 0.40 to
  0.51.
* The age already decides those contests. Of the contests lost by local
  ports, 87% go to an older flit and 13% to round robin at an equal level,
  and none to a younger flit of the class.
* In the 6,000-cycle window, a local body flit in the ring next to the edge waits
  for credit 1.04 cycles per flit sent on average, against 0.78 in the
  central 16 routers, because that ring merges into links that the edge
  sources fill.

These counts were taken with the probe as it was before the router units were
joined through interfaces, when it was bound to the flat front, request and
grant signals of the router. After that change the probe named signals that no
longer existed, and Verilator made them one-bit implicit nets, so it counted
nothing. It is now bound to the interface instances inside the router and
compiled with ``default_nettype none``, so a missing name stops the build. A
short ``fairness8`` run on seed 4 (plusargs ``warmup=500`` and ``window=2000``)
prints non-zero counts for every input port, for example 42,751 local flits
sent over the adaptive window. The figures above have not been taken again
with the rebound probe.

Two changes of the switch decision were tried, each built on a copy of the
tree and measured with the full ``fairness8`` run on seed 4. Neither is part
of the design, because neither brings the adaptive spread inside 15%, both
lower the weakest source and both lower the accepted throughput. The router,
4x4 and other 8x8 tests were not run on either change, and neither was
synthesized.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Change
     - Adaptive (accepted)
     - Dimension order (accepted)
   * - none (the design)
     - 0.841 to 1.324 (0.332)
     - 0.877 to 1.178 (0.331)
   * - accept takes the oldest granted VC of its input port, round robin
       among equal levels
     - 0.831 to 1.316 (0.325)
     - 0.866 to 1.160 (0.329)
   * - local heads ranked ``AGE_HOP`` epochs older in the output arbiters
     - 0.811 to 1.265 (0.326)
     - 0.885 to 1.094 (0.329)

The first change leaves the map nearly as it was, so the choice between the
VCs of one input port is not where the shares are decided. The second lowers
the edge columns between the corners to 0.970 to 1.071, but leaves the edge
rows high (up to 1.265) and takes the ring next to the edge down to 0.811.
With dimension order it brings every source within 15% (0.885 to 1.094),
which the specification does not ask of that run.

Source fair share measurements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fair share rule of the interface specification (Source fair share) was
set on short ``fairness`` runs of the 8x8 bench on seed 4 with a 2,000-cycle
warm-up and a 10,000-cycle window, the setting given with the plusarg
``fair``. In that window length sampling alone spans 0.960 to 1.034 of the
mean, so neighbouring settings are not clearly separated. Two forms of the
stamp were tried. The first stamped a led head from its send cycle, the second
stamps it from its presentation cycle, which is the rule of the
specification. Neither run had the escape bound of the routers, because the
enable that carries it to the routers was not yet driven.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stamp, ``PERIOD`` in cycles per flit, ``WINDOW`` in epochs
     - Adaptive
     - Dimension order
   * - rule off
     - 0.769 to 1.318
     - 0.851 to 1.213
   * - send cycle, 2.0, 32
     - 0.828 to 1.276
     - 0.852 to 1.176
   * - send cycle, 2.5, 16
     - 0.849 to 1.257
     - 0.866 to 1.158
   * - send cycle, 2.5, 32
     - 0.774 to 1.187
     - 0.881 to 1.162
   * - send cycle, 2.5, 64
     - 0.814 to 1.298
     - 0.881 to 1.147
   * - send cycle, 2.75, 32
     - 0.837 to 1.332
     - 0.876 to 1.159
   * - send cycle, 3.0, 32
     - 0.819 to 1.414
     - 0.863 to 1.284
   * - send cycle, 3.5, 32
     - 0.770 to 1.489
     - 0.845 to 1.313
   * - presentation, 2.5, 32
     - 0.861 to 1.221
     - 0.844 to 1.169
   * - presentation, 2.75, 32
     - 0.822 to 1.301
     - 0.873 to 1.185
   * - presentation, 3.0, 32
     - 0.864 to 1.324
     - 0.900 to 1.254

The reset value was fixed at 2.5 cycles per flit and 32 epochs (``FAIR``
0x00200028) before the full runs. The full ``fairness8`` run gave, over
40,000 cycles:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Design
     - Adaptive (accepted)
     - Dimension order
   * - rule off, RTL before the rule
     - 0.841 to 1.324 (0.332)
     - 0.877 to 1.178
   * - first attempt, stamp from the send cycle, no escape bound
     - 0.862 to 1.160
     - 0.920 to 1.100
   * - second attempt, stamp from the presentation cycle, no escape bound
     - 0.871 to 1.185
     - 0.907 to 1.093
   * - the design, second attempt with the escape bound
     - 0.870 to 1.315
     - 0.911 to 1.123

The first attempt also took ``hotspot_far8`` outside its limit (0.882 to
1.197), because a head held at admission lost the age of its wait, and it
could stamp a birth past ``t_p + 16*WINDOW``, which the progress bound does
not allow. The escape bound is part of the design, because without it the
packets of other sources queued in an escape VC behind a led packet pay its
lead, and the progress bound then grows by more than the window. With the
bound the spread is no narrower than with the rule off at the corners, and
the gain is in the weakest sources. The map of the design, adaptive::

  y=7  1.293 1.077 1.059 1.093 1.095 1.044 1.045 1.315
  y=6  1.002 0.884 0.921 0.956 0.978 0.942 0.874 0.997
  y=5  1.043 0.917 0.902 0.961 0.974 0.924 0.877 1.035
  y=4  1.057 0.917 0.954 0.994 0.997 0.990 0.894 1.053
  y=3  1.028 0.937 0.959 1.007 1.004 0.934 0.904 1.037
  y=2  1.039 0.913 0.953 0.985 0.956 0.943 0.913 1.053
  y=1  1.019 0.870 0.898 0.957 0.953 0.904 0.898 1.051
  y=0  1.246 1.048 1.041 1.125 1.080 1.062 1.019 1.199

Every source but the four corners lies within 0.870 to 1.125 of the mean. On
the same RTL ``hotspot_far8``, a case the rule was not set on, gives 0.882 to
1.135 and passes, ``latency8`` gives ``3*H + 7`` at every distance, and
``throughput8`` gives 0.325 flit per cycle per node in class 1 and 0.408 with
the four classes mixed (0.327 and 0.406 before the rule).

Coverage
--------

Every testbench that ``make test`` runs is built once, with Verilator line,
branch and user coverage (``--coverage-line --coverage-user``). Each test
writes its own coverage data file as it runs, and passes and failures are
counted as without coverage, so the test run is also the coverage run.
``make coverage`` merges the data files of the last whole-suite run and
reports. It runs ``make test`` first only when no such data exists. The 8x8
top-level bench, including its ``smoke8`` run in ``make test``, is not part of
the figures, and tests listed as known failures are not run.

Instance paths differ between benches and parameter sets, so the merge drops
them and keys every point by its place in the source. A point counts as hit
when any instance in any bench hit it. Verilator counts one line point for
each block of statements that run together, and one branch point for each arm
of an ``if``, a ``case`` item or a conditional operator. The target is 90% of
the line points and 90% of the branch points under ``rtl``, taken over the
whole design. The report also gives the figures per unit and lists the least
covered files, and ``build/sim/coverage/annotated`` holds the sources
annotated with their counts.

Exclusions
~~~~~~~~~~

Exclusions are made in the Verilator configuration file of the coverage build
(``dv/cover/cover.vlt``), each with its reason, and the report applies the
same file to the data.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - ``dv``
     - testbenches, cover modules and the RAM fault hook included by the RAM
       models are not part of the design
   * - Verilator's ``verilated_std.sv``
     - the simulator's own package
   * - ``rtl/*/*_checker.sv``
     - bound checkers hold only assertions and the shadow state that feeds
       them, and are not synthesized
   * - the mask functions of ``phk_secded_enc`` and ``phk_secded_dec``
     - they run only at elaboration, to build constant check-bit masks

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in modules under
``dv/cover``, each bound to the unit whose signals it observes. They read
internal signals of the unit and change no RTL file. Verilator's
``get_coverage()`` returns 0, so the report reads each point's count from the
merged data file and lists it as hit or missed by name. A missed point, or one
that no bench elaborated, fails ``make coverage``, unless it is listed in
``dv/cover/known_misses.txt``. A point bound to a unit that appears several
times, such as the switch arbiter of each router output, counts every
instance. There are 99 points.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Point
     - Event
   * - ``phk_ack_router_cover.ack_to_admit``
     - an ACK delivered to the admission unit
   * - ``phk_ack_router_cover.grant_to_admit``
     - a GRANT delivered to the admission unit
   * - ``phk_ack_router_cover.recall_to_admit``
     - a RECALL delivered to the admission unit
   * - ``phk_ack_router_cover.request_to_egress``
     - a REQUEST delivered to the egress
   * - ``phk_ack_router_cover.return_to_egress``
     - a RETURN delivered to the egress
   * - ``phk_ack_router_cover.output_contended``
     - two inputs asking for one output
   * - ``phk_admit_cover.open_sent``
     - a head sent open
   * - ``phk_admit_cover.ordered_sent``
     - a head sent ordered
   * - ``phk_admit_cover.sequence_wraps``
     - a flow's sequence number wrapping from 4095 to 0
   * - ``phk_admit_cover.head_waits_for_space``
     - a head that does not fit the free space at its destination starting to wait
   * - ``phk_admit_cover.wait_ends_open``
     - a wait ending with the head sent open
   * - ``phk_admit_cover.wait_ends_ordered``
     - a wait ending with the head sent ordered
   * - ``phk_admit_cover.request_while_waiting``
     - a request made for a head that waits
   * - ``phk_admit_cover.request_ahead``
     - a request made in the decision of a head that is sent
   * - ``phk_admit_cover.grant_after_head_sent``
     - a grant arriving after the head that made its request was sent
   * - ``phk_admit_cover.recall_returns_lease``
     - a RECALL returning free lease
   * - ``phk_admit_cover.wanted_ack_returns_lease``
     - an acknowledgement with the wanted flag returning free lease
   * - ``phk_admit_cover.credit_wait_keeps_cost``
     - a return while a head that fits waits for a credit, keeping its cost
   * - ``phk_admit_cover.return_ahead_of_request``
     - a RETURN sent ahead of the REQUEST of the same decision
   * - ``phk_admit_cover.pick_held_by_output``
     - the message pick held while ``space_out`` is stalled
   * - ``phk_admit_cover.fence_at_head``
     - a fence started by the read of a head
   * - ``phk_admit_cover.fence_at_ack``
     - a fence started by the read of an acknowledgement
   * - ``phk_admit_cover.fenced_frame_dropped``
     - a frame of a fenced flow dropped at the stage
   * - ``phk_admit_cover.fenced_ack_absorbed``
     - an acknowledgement of a fenced flow with its flow part absorbed
   * - ``phk_admit_cover.fenced_flow_reset``
     - a fenced flow cleared by ``FLOW_RESET``
   * - ``phk_csr_cover.several_tiles_report``
     - several tiles reporting errors in one cycle
   * - ``phk_csr_cover.status_set_and_clear``
     - a status bit cleared by a write and set by a report in one cycle
   * - ``phk_csr_cover.log_clear_meets_report``
     - an error log clear meeting a new report
   * - ``phk_csr_cover.flow_reset_by_lanes``
     - a ``FLOW_RESET`` write with only some byte lanes enabled
   * - ``phk_egress_decide_cover.head_expected``
     - a head found expected at its decision
   * - ``phk_egress_decide_cover.head_ahead_waits``
     - a head ahead of its expected number stored to wait
   * - ``phk_egress_decide_cover.head_ahead_waits_in_discard``
     - a head ahead of its expected number stored to wait while the port is in discard
   * - ``phk_egress_decide_cover.head_behind_retired``
     - a head behind its expected number retired at its decision
   * - ``phk_egress_decide_cover.bypass_taken``
     - a head sent past the store through the bypass
   * - ``phk_egress_decide_cover.next_head_same_vc``
     - the head behind a one-flit head selected from the VC under decision
   * - ``phk_egress_decide_cover.next_head_same_vc_leaving``
     - the head behind a one-flit head selected while the tail ahead of it leaves
   * - ``phk_egress_decide_cover.promotion``
     - a waiting packet promoted and appended
   * - ``phk_egress_decide_cover.promotion_in_discard``
     - a waiting packet promoted while the port is in discard
   * - ``phk_egress_decide_cover.promotion_chain``
     - a promotion followed at once by the next packet of the same flow
   * - ``phk_egress_decide_cover.promotion_chain_of_three``
     - a chain of three promotions of one flow in consecutive cycles
   * - ``phk_egress_decide_cover.promotion_held_by_head``
     - a promotion held a cycle by a head of its flow under decision
   * - ``phk_egress_decide_cover.flow_reset_flushes_waiting``
     - a flow reset flushing waiting packets
   * - ``phk_egress_decide_cover.fence_flushes_waiting``
     - a fence start flushing waiting packets
   * - ``phk_egress_decide_cover.flushed_packet_leaves``
     - a flushed packet passing the promotion register
   * - ``phk_egress_decide_cover.fence_started``
     - a fence started by a lost expected-number word
   * - ``phk_egress_decide_cover.fenced_head_retired``
     - a head of a fenced flow retired at its decision
   * - ``phk_egress_decide_cover.ack_meets_grant``
     - an acknowledgement and a GRANT waiting for the message port together
   * - ``phk_egress_decide_cover.ack_meets_recall``
     - an acknowledgement and a RECALL waiting for the message port together
   * - ``phk_egress_decide_cover.ack_then_grant_turn``
     - the message port taking the acknowledgement and then the grant unit message
   * - ``phk_egress_grant_cover.grant_sent``
     - a GRANT sent
   * - ``phk_egress_grant_cover.recall_sent``
     - a RECALL sent
   * - ``phk_egress_grant_cover.return_taken``
     - a RETURN taken
   * - ``phk_egress_grant_cover.return_meets_own_grant``
     - a RETURN of the chosen source taken in the cycle of its GRANT
   * - ``phk_egress_grant_cover.unexpected_message``
     - an unexpected REQUEST or RETURN
   * - ``phk_egress_grant_cover.chosen_waits_for_pool``
     - a chosen request that does not fit the pool
   * - ``phk_egress_grant_cover.wanted_ack_while_waiting``
     - an acknowledgement with the wanted flag sent while the chosen request
       waits
   * - ``phk_egress_grant_cover.classes_compete``
     - a choice with requests of more than one class pending
   * - ``phk_egress_grant_cover.quota_refill_jump``
     - a quota refill of eight weights at once
   * - ``phk_egress_grant_cover.unweighted_class_chosen``
     - a choice while only classes of weight 0 have requests pending
   * - ``phk_egress_output_cover.enter_on_stall``
     - discard entered on the TREADY stall limit
   * - ``phk_egress_output_cover.enter_on_disable``
     - discard entered because the port is disabled
   * - ``phk_egress_output_cover.leave_discard``
     - discard left
   * - ``phk_egress_output_cover.closing_beat``
     - a closing beat ending a cut frame
   * - ``phk_egress_output_cover.held_last_beat``
     - a held beat with TLAST transferred in discard
   * - ``phk_egress_reader_cover.head_waits_for_read``
     - a promoted packet appended alone to idle queues waiting a cycle for its table read
   * - ``phk_ingress_cover.body_error_drop``
     - a body error dropping a frame whose head has not left
   * - ``phk_ingress_cover.body_error_tail``
     - a body error closing a packet with an error tail
   * - ``phk_ingress_cover.gap_drop``
     - an idle gap dropping a frame whose head has not left
   * - ``phk_ingress_cover.gap_tail``
     - an idle gap closing a packet with a tail of its own
   * - ``phk_ingress_cover.one_beat_frame_error``
     - a body error on the first and last beat of a frame
   * - ``phk_output_unit_cover.escape_head_behind_tail``
     - a head entering an escape VC while flits of the last packet are still downstream
   * - ``phk_router_cover.local_head_follows_tail``
     - a head entering an adaptive VC of the local input in the cycle after the tail, while that VC is still owed credits
   * - ``phk_stat_cover.several_kinds``
     - one unit reporting two or more error kinds in one cycle
   * - ``phk_stat_cover.ecc_single``
     - a tile reporting error kind ``ECC_SINGLE``
   * - ``phk_stat_cover.dest_range``
     - a tile reporting error kind ``DEST_RANGE``
   * - ``phk_stat_cover.dest_disabled``
     - a tile reporting error kind ``DEST_DISABLED``
   * - ``phk_stat_cover.class_range``
     - a tile reporting error kind ``CLASS_RANGE``
   * - ``phk_stat_cover.len_range``
     - a tile reporting error kind ``LEN_RANGE``
   * - ``phk_stat_cover.short_frame``
     - a tile reporting error kind ``SHORT_FRAME``
   * - ``phk_stat_cover.long_frame``
     - a tile reporting error kind ``LONG_FRAME``
   * - ``phk_stat_cover.keep_hole``
     - a tile reporting error kind ``KEEP_HOLE``
   * - ``phk_stat_cover.gap``
     - a tile reporting error kind ``GAP``
   * - ``phk_stat_cover.ecc_double``
     - a tile reporting error kind ``ECC_DOUBLE``
   * - ``phk_stat_cover.hdr_copy``
     - a tile reporting error kind ``HDR_COPY``
   * - ``phk_stat_cover.error_delivery``
     - a tile reporting error kind ``ERROR_DELIVERY``
   * - ``phk_stat_cover.egress_drop``
     - a tile reporting error kind ``EGRESS_DROP``
   * - ``phk_stat_cover.stall``
     - a tile reporting error kind ``STALL``
   * - ``phk_stat_cover.port_disabled``
     - a tile reporting error kind ``PORT_DISABLED``
   * - ``phk_stat_cover.protocol``
     - a tile reporting error kind ``PROTOCOL``
   * - ``phk_stat_cover.flow_fenced``
     - a tile reporting error kind ``FLOW_FENCED``
   * - ``phk_switch_accept_cover.two_ports_granted``
     - a head granted two ports
   * - ``phk_switch_accept_cover.more_credits_chosen``
     - a head granted two ports taking the higher port for its free credits
   * - ``phk_switch_age_cover.oldest_wins``
     - a grant decided by age
   * - ``phk_switch_age_cover.equal_age_round_robin``
     - a grant between equal ages decided by round robin
   * - ``phk_switch_arb_cover.class0_in_profile``
     - a first-iteration grant to class 0 in profile
   * - ``phk_switch_arb_cover.class0_beyond_profile``
     - a grant to class 0 beyond its profile, in the weighted tier
   * - ``phk_switch_arb_cover.weighted_among_classes``
     - a weighted round robin choice among several classes
   * - ``phk_switch_arb_cover.weights_refilled``
     - a grant that refills the class quotas
   * - ``phk_switch_arb_cover.second_iteration_grant``
     - a grant in the second iteration

Results
~~~~~~~

Over ``make test`` on the present RTL the merged data gave the figures below.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - ``admit``
     - 93 of 93 (100.0%)
     - 181 of 181 (100.0%)
   * - ``csr``
     - 64 of 64 (100.0%)
     - 61 of 62 (98.4%)
   * - ``egress``
     - 221 of 221 (100.0%)
     - 390 of 405 (96.3%)
   * - ``ingress``
     - 38 of 38 (100.0%)
     - 59 of 60 (98.3%)
   * - ``prim``
     - 28 of 28 (100.0%)
     - 61 of 61 (100.0%)
   * - ``router``
     - 136 of 136 (100.0%)
     - 171 of 175 (97.7%)
   * - ``top``
     - 32 of 38 (84.2%)
     - 34 of 42 (81.0%)
   * - overall
     - 612 of 618 (99.0%)
     - 957 of 986 (97.1%)

The ``top`` unit is lowest because ``rtl/top/phk_fabric.sv`` has 1 of 7 lines
and 0 of 8 branches covered. All 101 cover points were hit.

Formal and mutation
-------------------

Formal proofs
~~~~~~~~~~~~~

The formal bench checks, on a router with one class, two VCs and two-flit
buffers, that no flit is lost, duplicated or interleaved within a VC, that
credits and routes are legal, and that the router makes progress while its
neighbours drain it. Three tasks use four-flit buffers, which reach the side
RAM of the input unit. One repeats the credit and order checks on every input,
one the packet, framing and route checks with only the local and west inputs
sending, and one covers the side RAM paths. The local sender follows the local
link rule and can send a head into VC 0 with one credit, right behind a tail,
while the neighbour senders keep that VC atomic. The environment, properties
and assumptions are given in Router formal proof, the notes kept with the
proof under ``dv/formal``. Every property is written as one expression for
SymbiYosys and again as concurrent SVA that runs in Verilator on the same
environment with random legal stimulus (``formal_sva`` bench). ``make formal``
runs the SymbiYosys tasks and ends with ``N passed, N failed``. Each line of
its summary gives the task, its mode, its depth and its result.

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
     - 10
     - bounded
   * - ``order``
     - watched VC leaves in order, once, with no gap
     - 11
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
     - reachability of tails, escape heads, the tagged flit, parallel
       outputs and a local head right behind a tail
     - 10
     - cover
   * - ``deep_links``
     - the ``links`` and ``order`` groups with four-flit buffers
     - 11
     - bounded
   * - ``deep_packets``
     - the ``framing``, ``packets`` and ``routes`` groups with four-flit
       buffers, local and west inputs only
     - 11
     - bounded
   * - ``deep_cover``
     - side RAM read, its same-address case and the fourth flit of a VC
       leaving, with four-flit buffers
     - 11
     - cover

On the present RTL all ten tasks pass at these depths, the longest
(``deep_packets``) in 957 s.

The depth counts the reset step. A drain that starts after step 4 cannot
reach the progress bound within depth 12, so the proof covers drains that
start with up to three cycles of traffic in the router, and simulation covers
the rest.

With four-flit buffers the first side RAM read comes at step 7 and the flit it
serves leaves at step 10. No task catches the same-address fault of review row
R3-4. The flit served by a same-address read leaves at step 11 at the
earliest, so the link checks need depth 12 to see the fault, and step 11 of
``deep_packets`` would take longer than the limit. A copy of the input unit
with the fault passes ``deep_links`` and ``deep_packets`` at depth 11, and the
fault is caught by the router tests. ``dv/formal/side_fault.sh`` makes the
fault copy under ``build`` and runs one task on it, and it passes only if the
task fails.

Mutation testing
~~~~~~~~~~~~~~~~

The mutation table ``dv/mutants/mutants.tsv`` holds 35 one-line faults. The
rows up to M40 were drawn with ``shuf`` across the units, half in control
logic, each fault picked from a fixed list of operators
(``dv/mutants/draw.py``), except M32 and M33, which were taken by hand as
described below. M41 to M45 were written by hand into the admission space
decision, the grant unit and the class choice of the egress. The table
holds the old text, the new text and the catching test of every row, as
``bench/test``. A row that names only a bench has not had its catching test
recorded yet. A survivor gets a new test or is proved equivalent with eqy or
SymbiYosys, and at most two are waived, each with a reason
(``dv/mutants/waived.tsv``).

``make mutants`` runs ``dv/mutants/run.py``. For every row it copies the
repository, replaces the old text on the recorded line, or on the nearest line
that holds exactly that text when lines have moved, builds the bench with the
project's own test runner and runs the named test first, then the other tests
of the bench until one fails. Tests listed as known failures are skipped.
Rows that have an eqy configuration in ``dv/mutants/equiv`` are proved
equivalent instead of simulated. A row with a SymbiYosys configuration there is
proved on a miter that holds the product module and the mutated one side by
side, the latter renamed with ``_gate``. The same proof is then run on the
controls of that row in ``dv/mutants/equiv/controls.tsv``, copies of the file
with a real difference, and the row counts as proved only when the proof passes
and every control fails with a counterexample. ``run.py --check`` builds nothing
and lists every row whose old text is no longer on its recorded line. The
outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Meaning
   * - killed
     - a test failed, including by the testbench's cycle watchdog, and the
       product passes that test
   * - test not passed by the product
     - the test that failed on the mutant also fails, times out or does not
       build on the product, so it proves nothing about the mutant
   * - survived
     - every test of the bench passed
   * - proved equivalent
     - eqy or the SymbiYosys miter proved the mutated design equivalent to
       the product, and the miter failed on each of its controls
   * - build error
     - the mutant does not build, so the row leaves the table
   * - line gone
     - the old text is no longer in the file, so the row leaves the table
   * - build killed by the system
     - the compiler was killed (for example out of memory) twice, so the row
       must be run again

Only a kill passes. A build error, a wall-clock time-out or a missing line
never counts as a kill. The product's verdict on a killing test is read from
the ``PASS`` lines of the test step's tally (``build/sim/tally.txt``), and a
test missing there is run on a product build of its own. A row that leaves the table is moved to
``dv/mutants/removed.tsv`` with its reason, and ``draw.py`` then adds rows,
with new identifiers, to keep at least 30 rows, half in control logic. The script ends
with ``N passed, N failed``, where waived rows count as neither, and exits
nonzero when a row fails. Rows run four at a time with two compile jobs each
(``MUTANT_PARALLEL`` and ``MUTANT_JOBS``), slow benches first.

The table gives the last run of every row, made on the RTL before held
destination space, and no row has yet been run on the held-space RTL. A run
on the present RTL was stopped after its first eight rows (M02, M11, M18, M19,
M32, M33, M35 and M36) ended in build errors. M41
to M45 have no recorded run. The admission and register block
rows were run earlier against their whole benches, so their catching tests are
not recorded yet and the runner still searches their bench in test
order. The router, egress and primitive rows were run on a shared eight-core
machine with one compile job each. Two rows at a time took 914 s for eight
router and egress rows, the primitive row and the M20 proof, and M04 and M08
took about 200 s each when run alone. M05 is in the tile counters, which the
register block bench also holds, so it runs against that bench and was killed by
``csr/directed`` in 21 s. M19 and M32 change the reset value of the
configuration register in each tile, which holds only while the tile is in
reset and shows at no port, so ``top/reset_config`` reads that register in every
tile through reset. M33 stops the age clock of the tile and was caught by
``top/hotspot_far`` on the flat 4x4 build. With that build the three rows took
2,790 s (M19) and 2,963 s (M33) each with two compile jobs on the shared
machine. On the library build, which rebuilds only the tile library of the row
and relinks the product's fabric objects, the last ``.ci/run`` killed M19 in
464 s and M32 in 466 s by ``top/reset_config`` and M33 in 516 s by
``top/hotspot_far``, and the 30 rows of the table at that time took 1,016 s
with four at once.

The rows in ``phk_node`` now build only the tile library on their copy and
link it with the fabric objects of the product bench, which the runner builds
once per run beside them. Verilator puts a hash of the whole library into the
wrapper and checks it when each tile model is made. ``dv/top8/tile_wrapper.py``
sets that hash, in the wrapper and in the library, from the wrapper text
alone, so a tile with other logic behind the same wrapper loads under the
product's objects. A mutated tile whose wrapper differs from the product's
(other ports, or other inputs taken as clocks) has the fabric compiled again
over its library instead. The makefiles copied from the product bench name
the testbench C++ sources relative to that bench's folder, and the runner
makes those paths absolute before it links.

M19 and M33 were run this way, two at a time with one compile job each. Each
row built its tile library in about 270 s and linked in about 20 s, and the
product bench took about 500 s from clean beside them. Both rows then stopped
at 5 ns on the ECC RAM checker of the admission tables (``clean copies
differ``), and the product bench built by the runner stops on the same
assertion, so these runs do not count as kills.

M26 and M28 left the table because they do not elaborate. Their faults index
past the tile array and past the four links of a tile, which lint and
elaboration reject, and the bench build accepts them only because the runner
turns Verilator's ``SELRANGE`` warning off. Every remaining data line of
``phk_fabric.sv`` either indexes past an array in the same way or ties off a
mesh-edge input that is read only with its valid, so M32 and M33 were taken
by hand from the data lines of ``phk_node.sv``.

M27 left the table because its line is gone (the input unit now records the
ordered mode in the side entry at arrival), and M31 was drawn in its place.

M03, M06, M07 and M15 left the table because their lines are gone after the
admission unit gained its stage register and moved its flow tables into
protected RAM. The head and body conditions now read ``stage_valid``, and the
open count and acknowledgement match of each flow are no longer registers in a
loop. M34 to M37 were drawn in their place, all in control logic to keep the
half, and none fell in the router. Each was run against its whole bench and
then against its named test, and each was killed.

Joining the router units through interfaces first moved the router rows
without changing their text. M09 and M13 hold a
reset condition (``if (!rst_n) begin``) that occurs several times in its
file, and the runner applies a row to the copy nearest its recorded line.
After earlier changes to the router and the output unit that copy had become
the arrival error register (M09) and the copy error register (M13), not the
statistics register and the link output register the rows were drawn on, so
their recorded lines were set back to those registers. The router rows were
then run again, two at a time with one compile job each on the shared machine
at a load average between 25 and 60. Every simulated row was killed by the
test named in the table, each in 887 s to 1,540 s, and M20 was proved
equivalent again in 746 s.

A later cleanup of the router interfaces removed the lines of M12 (the send
flag of an output port, now set in a loop over the input ports on
``send[out].first_valid``) and M38 (an exclusion, now written on
``requests.exclude_out``), so both rows moved to the removed list. M39 (control)
and M40 (data) were drawn in their place, which keeps 15 rows in control logic.
M39 takes the escape kind of the wrong grant for a head and is killed by
``router/random_seed1``. M40 resets ``elapsed_q`` of the input unit to all ones
instead of zero, and it survived every router test.

M40 is equivalent. The same reset clears ``fill`` and ``front.active``, and
``elapsed_q`` is read only while its VC holds flits or is inside a packet, so
its reset value is never read and the count written in the next cycle does not
depend on it. ``dv/mutants/equiv/M40.sby`` proves this on a miter of the two
input units with one class and four-flit buffers, so that the side RAM refill is
reached. Both copies power up in the same state (all zero) and start in reset.
Reset is free after the first cycle, and every output of the unit is compared
in every cycle. ABC's signal correspondence (``scorr``) followed by PDR proves
the miter without a depth bound. The proof fails at step 2 on both controls:
C01 (the rest of a packet no longer held at the top level, ``front.level``
differs) and C02 (``held_q`` reset to all ones, ``front.head`` differs). M40 is
waived with this reason as a third waiver beside M20 and M21, one more than the
specification allows, and the runner prints the excess at the end of every
run. The row took 37 s on the shared machine, 11 s for the proof and 12 s and
13 s for the controls. A run of the same miter at product sizes (four classes
and 16-flit buffers) was stopped after 30 minutes in ``scorr`` without a
result.

M21 resets ``packet_vc`` of the admission unit to all ones instead of zero, and
it is equivalent. ``packet_vc`` is read only while ``in_packet`` is set, the
same reset clears ``in_packet``, and only a head that is sent sets it, in the
cycle that loads ``packet_vc`` with the VC of that head.
``dv/mutants/equiv/M21.sby`` proves this on a miter of the two admission units
(``phk_admit_miter``) of a 2x2 mesh, which keeps every flow table and
space count of the unit, because the mesh size sets only how
many there are. Both
copies power up in the same state (all zero) and start in reset, and reset is
free after the first cycle. Every input is free in every cycle, including
``node_id``, ``now`` and the configuration, and every output of the unit is
compared in every cycle. ABC's ``scorr`` proves every output equal without a
depth bound, and PDR is left with nothing to prove. The proof fails at step 4
on both controls: C03 (a head loads all ones into ``packet_vc``,
``to_router.vc`` differs) and C04 (``in_packet`` set by reset,
``to_router.valid``, the flit and the statistics differ). The row took 180 s on
the shared machine through ``run.py --row M21``, 21 s for the proof and 125 s
and 32 s for the controls. The same proof with the mesh set to 4x4 and to 8x8
(``-G MESH_X=4 -G MESH_Y=4`` on the ``read_slang`` line, run by hand) passed in
108 s and 1,858 s. M21 stays waived with this reason, so three rows are still
waived against the two the specification allows.

After the switch arbiter picked its class once per slot, M20 moved to line 177,
the class loop of the weighted round robin state that its eqy proof covers.
Later changes moved the text of 16 rows off their recorded lines, as
``run.py --check`` reports. Followed through the history of each file from the
change that set the row, every recorded line leads to the copy of the text
nearest it, so only the line numbers of the table were updated. M39 and M20
were then run alone, two at a time with one compile job each on the shared
machine. M39 was killed by ``router/random_seed1`` in 308 s, on a test that the
product passes, and M20 was proved equivalent again in 256 s. The other router
rows (M04, M08, M09, M13, M23 and M24) were then run the same way, and each was
killed by the test named in the table in 122 s to 148 s, on tests that the
product passes. The egress, primitive and ingress rows followed, and each was
killed in 33 s to 151 s (413 s for the ten, two at a time), which recorded
``ingress/good_seed1`` and ``ingress/errors_seed1`` as the catching tests of M14
and M16. The register block, admission and top-level rows and the whole table
have not been run since M39 and M40 were drawn.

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
   * - M04
     - ``router/phk_switch_alloc.sv``
     - control
     - killed
     - router/switch_match
   * - M05
     - ``top/phk_tile_stats.sv``
     - control
     - killed
     - csr/directed
   * - M08
     - ``router/phk_switch_alloc.sv``
     - control
     - killed
     - router/tier_wrr_local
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
   * - M13
     - ``router/phk_output_unit.sv``
     - control
     - killed
     - router/random_seed1
   * - M14
     - ``ingress/phk_ingress_queue.sv``
     - control
     - killed
     - ingress/good_seed1
   * - M16
     - ``ingress/phk_ingress.sv``
     - data
     - killed
     - ingress/errors_seed1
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
     - killed
     - top/reset_config
   * - M20
     - ``router/phk_switch_arb.sv``
     - data
     - proved equivalent (eqy)
     - bench router
   * - M21
     - ``admit/phk_admit.sv``
     - data
     - proved equivalent (SymbiYosys), waived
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
     - killed (earlier run)
     - admit/illegal_acks_seed1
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
   * - M31
     - ``prim/phk_age_arb.sv``
     - data
     - killed
     - prim/age_arb_seed1
   * - M32
     - ``top/phk_node.sv``
     - data
     - killed
     - top/reset_config
   * - M33
     - ``top/phk_node.sv``
     - data
     - killed
     - top/hotspot_far
   * - M34
     - ``ingress/phk_ingress_queue.sv``
     - control
     - killed
     - ingress/good_seed1
   * - M35
     - ``egress/phk_egress_writer.sv``
     - control
     - killed
     - egress/random_seed1
   * - M36
     - ``egress/phk_egress_output.sv``
     - control
     - killed
     - egress/ecc_double
   * - M37
     - ``ingress/phk_ingress.sv``
     - control
     - killed
     - ingress/good_seed1
   * - M39
     - ``router/phk_input_unit.sv``
     - control
     - killed
     - router/random_seed1
   * - M40
     - ``router/phk_input_unit.sv``
     - data
     - proved equivalent (SymbiYosys), waived
     - bench router
   * - M41
     - ``admit/phk_admit.sv``
     - control
     - not yet run
     - admit/random_seed1
   * - M42
     - ``admit/phk_admit.sv``
     - data
     - not yet run
     - admit/grant_then_recall
   * - M43
     - ``egress/phk_egress_grant.sv``
     - control
     - not yet run
     - grant/random_seed1
   * - M44
     - ``egress/phk_egress_grant.sv``
     - control
     - not yet run
     - grant/recall_once_seed1
   * - M45
     - ``egress/phk_egress_classes.sv``
     - control
     - not yet run
     - egress/class0_profile

M04 and M08 corrupt the outputs that the switch allocator reports as taken by
an input (``first_accepted`` and ``second_accepted``). These only steer the
arbiter pointers, the weighted round robin quotas, the class 0 bucket and the
second iteration, so every flit still leaves on the right port in order and
only rate and share checks can see them. Three router tests measure them at
the ports with every receiver returning credits at once.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Traffic and check
     - Real design
   * - ``switch_match``
     - West holds class 1 packets for east and class 2 packets for north, and
       south holds class 3 packets for east. East must send at least 0.95
       flits per cycle, because south always has a flit for it, and east and
       north together at least 1.4.
     - east 0.975, north 0.508
   * - ``tier_wrr_local``
     - The ``tier_wrr`` weights (1, 2, 4 and 8) on the local output, fed by
       west, south, north and east. Every class share must be within 0.02 of
       its weight.
     - every share within 0.0001
   * - ``tier_c0_cross``
     - The ``tier_c0`` profile on east with extra west and south traffic for
       north, so that class 0 is also granted by the second iteration. East
       must be busy in 95% of its cycles with every share within 0.02 of the
       model.
     - class 0 share 0.436 against 0.4375

With M04 the second iteration never grants, and ``switch_match`` measures
0.802 flits per cycle on east. ``tier_c0_cross`` also fails on M04, with east
busy in 89% of its cycles and a class 0 share of 0.397 against 0.461. M08
marks the local output as taken whenever some input has no second grant, so
its quota is refilled in nearly every cycle and the weights are lost.
``tier_wrr_local`` measures a class 1 share of 0.625 against 0.133.
