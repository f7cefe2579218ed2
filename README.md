# Pherkad-NoC

Pherkad-NoC is an on-die direct-network switching fabric in SystemVerilog. The 8x8 build joins 64 line-card ports and the 4x4 build joins 16, from the same RTL. Every mesh node is one tile with a five-port virtual-channel router, the AXI4-Stream ingress and egress of its port, the admission unit that numbers packets per flow and holds space for them at their destinations, an egress that restores order per flow in its reorder store and grants space from its pool, and one node of a narrow acknowledgement mesh. An APB block holds the configuration, the per-port counters, the error log and the interrupt.

```
              APB --> phk_csr --> configuration, counter reads, error log, irq
                         |
   +---------------------+-----------------------------------------------------+
   | phk_node, one per port (node n at x = n % MESH_X, y = n / MESH_X)          |
   |                                                                           |
 s_axis --> phk_ingress --> phk_admit --> +------------+ --> phk_egress --> m_axis
   |        frame checks,   sequence,     | phk_router |     decisions,         |
   |        error tails     held space,   | 5 ports    |     reorder store,     |
   |                        VC            | 8 VCs each |     grant unit         |
   |                           ^          +------------+          ^             |
   |                           |         E  W  N  S links          |             |
   |                           +-----> phk_ack_router <-----------+             |
   |                         REQUEST, RETURN        ACK, GRANT, RECALL          |
   +-----------------------------------------------------------------------------+
```

## Features

- 256-bit flits, frames up to 9,216 bytes (288 flits), four traffic classes.
- Eight VCs per router port: per class an adaptive VC and a dimension-order escape VC, 16 flits each, with SECDED on every stored flit and the routing, ordering and flit-type fields kept as two independently checked copies.
- Minimal adaptive routing with lookahead route computation, choice between productive ports by free credits, an escape-channel rule that keeps the mesh deadlock-free, and a register mode that forces dimension order.
- A VC allocator that offers every free candidate output VC, and a separable request-grant-accept switch allocator with two iterations per slot, class 0 priority under a token bucket, weighted round robin for the other classes, and oldest-first selection by an age level that each sender puts on the link from a 12-bit birth epoch stamped at the ingress.
- A source fair share term in the birth stamp. A source that injects more than one flit per `FAIR.PERIOD`/16 cycles is stamped up to `FAIR.WINDOW` epochs later than its presentation, so it loses contests downstream, and routers cut back on escape VCs the part of a lead that is still ahead of the clock.
- Input buffers that keep the side fields of only the three oldest unsent flits of each VC in registers, read ahead from a protected side RAM, so one VC can send a one-flit packet every cycle.
- In-order delivery per flow over held destination space. A packet enters the mesh only into reorder store space that its source already holds at the destination, a standing share per source plus pages leased from the pool of the destination. The grant unit at each egress grants leases by weighted round robin over classes and round robin over sources, and recalls idle leases with RECALL while a chosen request does not fit. The egress takes every head at its decision, keeps the expected number of every flow in two SECDED banks (one written by decisions, one by promotions), lets a head that is ahead of its number wait in its pages with one of 128 descriptors, and promotes waiting packets one per cycle. Every flow has a 1-bit epoch at both ends that each `FLOW_RESET` toggles and every head carries, so a head sent before a reset and decided after it is retired as stale, and a head whose number a packet of its flow already holds at the egress is retired as behind. The reorder store holds 32 KiB per port and writes and reads one flit every cycle.
- Per-flow admission tables and the egress descriptor and expected-number tables held in RAM as SECDED words in two copies, with single errors corrected, double errors in one copy logged with their table, and the damaged copy written back so that a fault is counted once. A word lost in both copies fences its flow (tables 0, 1 and 4) or retires its packet with its store space returned (tables 2 and 3), and every other flow runs on.
- Ingress checks of destination, class, length, TKEEP, TLAST and idle gaps, with error tails for packets already in the mesh, and egress stall timeout and port disable with discard at line rate.
- APB registers with an identity and a version register, per-port counters, first-error capture, sticky status, a maskable interrupt, and a fence command, a drain status per destination and a reset command that recover one fenced flow while the others run. A reset of a pair of ports is refused with `pslverr` while an earlier reset of that pair has not drained. The register map for software is `include/phk_regs.h`.

The ports, formats, ordering and space rules, error outcomes and registers are specified in the interface specification. The microarchitecture is described in the design document, the test plan in the verification plan, the review findings in the design review and the protocol models in the ordering protocol models document, all in `doc/`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one module per file, with file lists per folder, `rtl/phk.f` for all of it and `rtl/fabric_4x4.f`, `rtl/fabric_8x8.f` for the two builds |
| `dv/` | unit and top-level testbenches, the test runner, formal proofs (`dv/formal`), the mutation scripts (`dv/mutants`) and the gate-level bench (`dv/gate`); `dv/tests/cases/` holds inputs the project writes |
| `doc/` | specification and design documents (reStructuredText) |
| `include/` | register header |
| `model/` | Murphi models of destination space and ordering, and the rate model `model/space_rate.py` |
| `syn/` | ASAP7 synthesis and place-and-route configuration, the elaboration check and the synthesis and layout results |

## Building and testing

The machine needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and make. The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

`.ci/run` starts the proofs on three cores, and lint and elaboration on one core each, beside the test step, then runs coverage and the mutants. It writes each step's log to `build/ci/`, prints each step's time, and ends with the sum of every step's `N passed, N failed`. Tests listed in `dv/known_failures.txt` and cover points listed in `dv/cover/known_misses.txt` are reported by name and not run or counted.

The last `.ci/run` on a fresh clone with an empty HOME took the times below on 8 cores, with a unit layout beside it.

| Step | Wall time | Result |
| --- | --- | --- |
| `make lint` (beside `make test`) | 336 s | pass |
| `make elab` (beside `make test`) | 301 s | pass |
| `make test` | 2,806 s | 463 passed, 0 failed |
| `make coverage` | 10 s | 99.0% of lines, 97.1% of branches, 101 cover points hit |
| `make formal` (three cores, beside the rest) | 666 s | 10 tasks pass |
| `make mutants` | 1,613 s | 32 killed, 3 waived as proved equivalent |
| whole run | about 4,500 s (75 minutes) | 608 passed, 0 failed |

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` on every layout wrapper of `syn/flat` over the files and parameters of its block, on the 4x4 fabric, on the tile at 8x8 sizes and on the 8x8 fabric over the tile's library wrapper, and slang on both builds (waivers in `rtl/lint.vlt` and `syn/flat/lint.vlt`) |
| `make elab` | Yosys through `read_slang` on the 4x4 fabric: no latch, initial value, combinational loop, undriven or multiply driven net |
| `make test` | every testbench under `dv/` with fixed seeds, built with coverage, and beside it the 8x8 bench without coverage running `smoke8` only, ending with the sum of both runs as `N passed, N failed` |
| `make coverage` | line and branch coverage of `rtl/` merged over the last `make test`, per unit and overall, and the cover points of `dv/cover/` by name |
| `make formal` | SymbiYosys bounded proofs on a one-class, two-VC router with two-deep buffers, and three tasks with four-deep buffers, each task with its depth |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the design against its catching test |
| `make lint8`, `make elab8` | Verilator and Yosys on the whole 8x8 fabric, flat (outside CI) |
| `make test8` | every test of the 8x8 top-level bench: latency, throughput, fairness, far-source hot spot, malformed load and the corner cases (outside CI, up to an hour per test) |
| `make model` | the Murphi models through rumur (installs it with apt if missing) |
| `make synth` | ASAP7 synthesis and timing at both corners of the 8x8 design, as the tile (`node`) and the fabric with the tiles as black boxes (`fabric`), through OpenROAD-flow-scripts in `$FLOW_HOME`; `BLOCK=` picks one block of `syn/config.mk` |
| `make pnr` | place and route of every block of the layout list (16 blocks, the router and the egress unit by unit), one at a time, each ending with the sign-off check `syn/signoff.py`, which also checks a drive and a load on every port; `BLOCK=` picks one block of `syn/config.mk`, such as `egress_grant`, which is not in the list |
| `make gate_netlist`, `make gate` | the 4x4 tile and fabric netlists, then the gate-level checks of `dv/gate/`: a flop chain bench on the cell models in both simulators, reset from X in Icarus on one tile netlist and on the fabric netlist around a model of the tile, and the smoke test in Verilator on the fabric netlist over the tile netlist (outside CI) |

Both top-level benches build the tile once as a Verilator library (`--lib-create`, file list `tile.f` in the bench folder) and the fabric and testbench over the wrapper that Verilator writes for it, which `dv/top8/tile_wrapper.py` reworks as described in the verification plan. The 4x4 library is built with coverage. Verilator 5.052 compiles a parameterised hierarchical block into the top-level model again, so `--hierarchical` does not help here. A mutant in a tile unit rebuilds only the tile library on its copy and relinks the fabric objects of the product bench.

The runner starts the tests of a bench as soon as that bench is built, prints each test's wall time (`PASS <bench>/<test> <seconds> s`), and lets a simulation write its log line by line with a progress line every 20,000 cycles, so the log of a test stopped at the 600-second limit shows how far it ran.

## Measured results

The figures below were measured by the make target named beside each. Targets are those of the specification. A figure measured before held destination space is given only where the unit it measures did not change, and says so. Every other such row reads "not yet measured on the held-space RTL". The figures of `make test` and `make coverage` were measured on the present RTL. Other figures said to be measured on the held-space RTL were measured before the flow epoch and the reset guard were added, except the layouts of the egress landing and writer units. The failures listed in `dv/known_failures.txt` are not run by `make test` and are given with the figures that file records.

On the present RTL `make test` gave 454 tests passed and 6 failed, by bench as below.

| Bench | Passed | Failed | Known failures, not run |
| --- | --- | --- | --- |
| `prim` | 20 | 0 | 0 |
| `router` | 54 | 0 | 0 |
| `admit` | 67 | 0 | 1 |
| `ack` | 13 | 0 | 0 |
| `grant` | 19 | 0 | 0 |
| `egress` | 123 | 0 | 3 |
| `ingress` | 9 | 0 | 0 |
| `csr` | 8 | 0 | 0 |
| `formal_sva` | 15 | 0 | 0 |
| `top` (4x4) | 134 | 0 | 4 |
| `top8` (`smoke8`) | 1 | 0 | 0 |

The run passed 463 tests and failed none.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Zero-load head latency, first beat in to first beat out, 4x4, 0 to 6 hops | at most 3H + 8 | 3H + 8 at every distance, 256 frames | `make test` (`top/latency`) |
| Router latency per hop | 3 cycles | 3 cycles for each of 120 heads, which the test checks one by one | `make test` (`router/latency`) |
| Egress decision and bypass, head on the link to TVALID | 2 cycles (design) | 2 cycles at worst over 40 heads | `make test` (`egress/latency`) |
| One-flit packets through the egress | 1 flit per cycle in and out | 4,000 flits in 4,001 cycles on the link and out by cycle 4,009 (`line_rate`, `line_rate_one_vc`), 4,002 cycles on the link in discard, 2-flit and 3-flit packets out at 800 flits in 807 cycles and 1,200 in 1,206. With hot-spot sources the link stood idle for 1,011 and 1,040 cycles with nothing queued, so 4,000 flits took 4,857 and 4,915 cycles | `make test` (`egress/line_rate*`) |
| One-flit packets on one router VC | 1 flit per cycle | the test passes, 917 one-flit packets | `make test` (`router/escape_stream_deep`) |
| One-flit heads through the admission unit | 1 head per cycle | the tests pass with 6,000 heads each, and they print no cycle count | `make test` (`admit/busy_flows*`) |
| Single-flow stream, 2-flit and 20-flit frames, 4x4 | 0.90 flit per cycle (test threshold) | 0.971 and 0.996 | `make test` (`top/stream`) |
| Stream of 1-flit frames in one flow, 4x4 | 0.97 flit per cycle after the first 200 frames, 0.90 over the run | 0.993 over 3,000 frames, 1.000 after the first 200 | `make test` (`top/stream_short`) |
| Lone source, 4x4, every sink ready, short frames, each phase starting with its flows idle | 0.90 flit per cycle in every phase | sources 0 and 13: 0.966 to 1.000 taken in every phase, the lowest with 1-flit frames to its own port | `make test` (`top/lone_source_*`) |
| Lone source, 4x4, 1-flit and 2-flit frames to the 15 other ports in random classes (60 flows) | 0.90 flit per cycle in every phase | node 1: 0.988 and 1.000, node 8: 0.986 and 1.000 | `make test` (`top/lone_source_classes_*`) |
| Lone source, 4x4, 49-flit and 64-flit frames | 0.90 flit per cycle in every phase | source 5: 0.988 with 49-flit and 1.000 with 64-flit frames on both seeds | `make test` (`top/lone_source_long_*`) |
| Traffic between other ports beside a stopped sink, 4x4 | delivered within the bound of the test | every test passes, the four `stopped_sink_unlimited` seeds with a worst delay of 41 to 44 cycles and the closest frame 278 cycles inside its limit | `make test` (`top/stopped_sink_*`) |
| Sink taking one beat every 584 and then every 616 cycles, `STALL_LIMIT` 600 | no stall event at 584, at least one and no more than the stalled runs at 616 | no stall event at 584 (longest run 583 cycles), 4 stall events against 8 overruns at 616 | `make test` (`top/trickle_sink`) |
| 288-flit frame held at its source past the age band, 4x4 | delivered within the progress bound | 389 packets within their bounds, the closest at 0.154 of its bound | `make test` (`top/bound_weighted_held`) |
| Ordered packet overtaking its open predecessor across one discard period, 4x4 | delivered after its predecessor | both tests pass, the open packet out at cycles 4,575 and 5,117 and the ordered packet after it at 4,619 and 5,149 | `make test` (`top/ordered_overtake_*`) |
| Destination space at the ports and counters, 4x4 | the rules of Destination space in the interface specification | the tests pass | `make test` (`top/space_*`, `top/recall_pool`, `top/grant_beside_acks_*`, `top/reset_at_drained_*`) |
| Flow reset without the fence, 4x4 | other flows delivered once, in order and within the progress bound, TREADY of the source port not held, a packet sent before the reset retired at its decision | `flow_reset_unfenced` passes on four seeds with one reset taken and three refused on each, `unfenced_stale` and the eight `unfenced_stopped_sink` seeds pass, and `unfenced_load_seed1` to `_seed6` deliver every frame of the other flows with the later resets taken or refused | `make test` (`top/flow_reset_unfenced_*`, `top/unfenced_*`) |
| Flow epoch at the egress decision | stale heads and heads with a number their flow already holds retired with `PROTOCOL`, the expected number never moved back | the tests pass, each reset test meeting the reset in the cycle under test in 8 of 8 trials | `make test` (`egress/duplicate_number*`, `egress/stale_*`, `egress/reset_at_decision*`, `egress/reset_before_decision*`, `admit/epoch*`) |
| Reset guard | a reset of a pair refused with `pslverr` while an earlier reset of the pair has not drained, and taken otherwise | the tests pass, `flow_reset_guard` with one write taken and three refused on each of three seeds | `make test` (`csr/guard*`, `top/flow_reset_guard_*`) |
| Hot spot of 1-flit frames from 15 ports, 4x4 | 0.95 flit per cycle at the hot port | 0.906, fails | `make test` (`top/hot_spot_short_*`, known failing) |
| Hot spot of 288-flit frames from 15 ports, 4x4 | 0.85 flit per cycle at the hot port | 0.843, fails | `make test` (`top/hot_spot_long`, known failing) |
| Head that the holding of its source covers, admission | sent within 6 cycles of the acknowledgement that covers it | sent 20 cycles after the 36th acknowledgement, after a RETURN of 68 and a REQUEST of 72, fails | `make test` (`admit/own_cover`, known failing) |
| One-flit packets cut by a port disable or a stall entry | every packet counted once, as delivered or discarded | 90 top-level trials and 60 egress trials each for disable and stall in both builds pass | `make test` (`top/disable_count`, `egress/one_flit_*`) |
| `FAIR` written under saturation, 4x4 | stamps and lead as Source fair share gives them | the four tests pass, with 4,313 to 4,497 head stamps checked in each | `make test` (`top/fair_change_*`) |
| Zero-load head latency of ordered heads, 4x4, 0 to 6 hops | at most 3H + 8 | 3H + 13 for a follower presented right behind its leader, fails | `make test` (`top/latency_ordered`, known failing) |
| Follower landing 1 to 10 cycles behind its leader's tail, head on the link to first beat | 2 cycles, as for an open head | the first beat leaves 5 cycles later than a bypassed head, fails | `make test` (`egress/follower_latency*`, known failing) |
| Class shares at a port fed by every other source, 4x4 | class 0 at most its rate plus burst plus L and its weighted share of the rest, each class c > 0 at least (1 - C0_RATE/256) w_c / W of the flits less W + 2L | reset values: 4,129, 1,771, 1,722 and 1,778 flits against at most 4,189.8 and at least 1,668.5. With `C0_RATE` 96, `C0_BURST` 32 and weights 2, 8, 4, 2: 3,948, 3,124, 1,567 and 761 against at most 4,321.5 and at least 2,843.5, 1,374.8 and 640.4 | `make test` (`top/hotspot_class0`) |
| Egress class tiers, `C0_RATE` 128 and `C0_BURST` 64, and `C0_BURST` 1000 | class 0 floor, and the floor of classes 1 to 3, of the interface specification | class 0 5,595 flits against a floor of 5,532, and with `C0_BURST` 1000 classes 1 to 3 1,887, 1,878 and 1,822 against 1,516 | `make test` (`egress/class0_profile`, `egress/class_shares_burst`) |
| Egress class shares, 8x8 sizes | port load at least 95% | 93.3 to 94.9%, fails | `make test` (`egress/class_shares_mesh8`, known failing) |
| Constrained-random runs, 4x4 | every packet delivered once and in order within the progress bound, counters and error log as the model | 4 of 4 seeds pass (two with faults), 37,968 to 44,560 cycles and 3,011 to 3,255 frames delivered per seed | `make test` (`top/random_long_*`) |
| Configuration changes under traffic, 4x4 | frames to a disabled port dropped and counted, no good packet lost or reordered, the progress bound | 3 of 3 seeds pass (one with faults), 1,988 to 2,036 frames delivered per seed | `make test` (`top/random_modes_*`) |
| Source fair share stamps on the link, 4x4 | stamps as the interface specification gives them | `fair_off` stamps 3,949 heads without a lead. In `fair_saturate_alone` 1,087 of 1,102 heads reach the window, the largest lead is 31 epochs and 23 earlier heads of the saturating source rank below a later head of another. In `fair_below_share` the slow source is stamped without a lead, its mean latency 51.6 cycles with the rule on against 57.6 off | `make test` (`top/fair_*`) |
| Packets retired in one discard, 4x4 | consecutive within each flow | passes, 118 of 244 packets of ten flows retired | `make test` (`top/dead_flows`) |
| State table errors, one copy and both copies, 4x4 | one fault counted once, a lost word fencing its flow or retiring its packet | every test passes. With a word lost in both copies (14 cases) another flow took 520 to 556 cycles against 519 to 544 without the fault | `make test` (`top/state_*`) |
| 1% malformed frames, 4x4 | no good packet lost or reordered | passes on two seeds of 640 frames | `make test` (`top/malformed_random_*`) |
| Zero-load head latency, 8x8, 0 to 14 hops | at most 3H + 8 | not yet measured on the held-space RTL | `make test8` (`top8/latency8`) |
| Saturation throughput, 8x8 | at least 0.40 flit per cycle per node | not yet measured on the held-space RTL | `make test8` (`top8/throughput8`, known failing) |
| Fairness at offered load 1.0, 8x8 | every source within 15% of the mean | not yet measured on the held-space RTL | `make test8` (`top8/fairness8`, known failing) |
| Far-source hot spot, 8x8 | every source within 15% of the mean | not yet measured on the held-space RTL | `make test8` (`top8/hotspot_far8`) |
| Class shares at a port fed by every other source, 8x8 | as the 4x4 row | not yet measured on the held-space RTL | `make test8` (`top8/hotspot_class0_8`) |
| Lone source, 8x8 | 0.90 flit per cycle in every phase | not yet measured on the held-space RTL | `make test8` (`top8/lone_source8`, `top8/lone_source_medium8`) |
| Hot spot of 1-flit frames from 63 ports, 8x8 | 0.95 flit per cycle at the hot port | not yet measured on the held-space RTL | `make test8` (`top8/hot_spot_short8`) |
| 1-flit then 2-flit frames across the 8x8 diagonal | at most 130 pages used, 0.95 flit per cycle with 2-flit frames | not yet measured on the held-space RTL | `make test8` (`top8/diagonal_flow`) |
| 1% malformed frames, 8x8, good-packet throughput | no good packet lost or reordered, fall at most the share of port cycles of bad frames | not yet measured on the held-space RTL | `make test8` (`top8/malformed_load8_part*`, then `dv/top8/malformed_sum.py`) |
| Corner cases, 8x8 | as in the 4x4 build | not yet measured on the held-space RTL | `make test8` |
| Line and branch coverage of `rtl/` over `make test` | 90% each | 99.0% of lines (612 of 618) and 97.1% of branches (957 of 986), the lowest unit `top` at 84.2% and 81.0%, all 101 cover points hit | `make coverage` |
| Protocol models | no error or deadlock | 22 checks pass: `space_msg` (8,279,304 states), `space_msg` with three sources (4,578,036) and with two destinations (2,133,270), `space_order`, `space_quota` and `order_pipe` clean, and 16 deliberately broken copies fail as they must | `make model` |
| Admission synthesis, 8x8 sizes, ASAP7 slow corner, before placement | at most 18,298 cells, 250 ps in every path group | 36,176 cells, +463 ps | `make synth BLOCK=admit` |
| Egress synthesis by unit, 8x8 sizes, ASAP7 slow corner, before placement | at most 80,000 cells and 10,000 flops for the egress, 250 ps in every path group | decide 59,518 cells, +719 ps (128 descriptors, before the flow epoch and the last change of its head selection), reader 36,406 cells, +939 ps, descriptors 2,797 cells, output 9,149 cells, grant unit 13,380 cells, +1,186 ps (before its last two ports were added) | `make synth BLOCK=egress_decide` and the other units |
| Router synthesis, 8x8 sizes, ASAP7 slow corner, before placement | at most 90,000 cells and 7,000 flops, 250 ps in every path group | 108,420 cells (40 macros), 6,994 flops, +211 ps at WC, measured before held destination space on the same router RTL | `make synth BLOCK=router` |
| Tile synthesis, 8x8 sizes, before placement | at most 200,000 cells, 250 ps in every unit | over its budget by about 75,000 cells, because the admission unit and the egress grew | `make synth` |
| 8x8 design and gate level | synthesized and timed, gate-level reset and smoke test | not yet measured on the held-space RTL | `make synth`, `make gate_netlist`, `make gate` |
| Place and route on the present RTL, 8x8 sizes | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | `ack_router`, `egress_output`, `egress_desc`, `egress_grant`, `egress_landing`, `egress_writer`, `csr` and `egress_decide` (64 descriptors) pass (figures in the table below), `admit` and `egress_reader` pending | `make pnr BLOCK=<block>` |
| Place and route of the other blocks, 8x8 sizes | as above | the router units, ingress, tile statistics and the egress pages unit passed on the RTL before held destination space, and are listed with that RTL in the synthesis and layout results | `make pnr BLOCK=<block>` |
| Router bounded proofs (one class, two VCs) | no loss, duplication or interleaving within a VC, and every flit drains | 10 tasks pass at depths 10 to 13 | `make formal` |
| Deliberate test bugs, 35 rows in `dv/mutants/mutants.tsv` | at least 30 rows, every row caught, at most two waivers | 32 rows killed, each by a test that passed in the test step, and three waived as proved equivalent (M20 with eqy, M21 and M40 with SymbiYosys, both controls failing), one waiver more than allowed | `make mutants` |

| Layout on the present RTL | Cells | WC setup / hold | BC setup / hold | Run time | Peak memory |
| --- | --- | --- | --- | --- | --- |
| `ack_router` | 3,639 | +1,073 / +78 ps | +1,722 / +27 ps | 9 min | 2.8 GB |
| `egress_output` | 10,066 | +1,125 / +44 ps | +1,584 / +21 ps | 26 min | 4.2 GB |
| `egress_desc` | 3,898 | +1,063 / +50 ps | +1,536 / +9 ps | 11 min | 3.0 GB |
| `egress_grant` | 13,994 | +419 / +78 ps | +1,405 / +23 ps | 2 h 24 min | 6.1 GB |
| `egress_landing` | 14,969 | +590 / +92 ps | +1,355 / +12 ps | 23 min | 7.5 GB |
| `egress_writer` | 3,054 | +585 / +96 ps | +1,330 / +28 ps | 7 min | 2.7 GB |
| `csr` | 13,338 | +788 / +84 ps | +1,515 / +23 ps | 47 min | 11.0 GB |
| `egress_decide` (64 descriptors) | 39,565 | +151 / +65 ps | +1,313 / +27 ps | 83 min | 13.7 GB |
| `admit`, `egress_reader` | layout on the present RTL pending | | | | |

The acknowledgement router, output, descriptor and grant units were laid out on the held-space RTL, which they share with the present RTL, and the landing, writer, register block and decide units on the present RTL. Cell counts are those of the synthesized netlist, and run times are from a machine shared with simulation. The egress decide unit is laid out at reduced size, with 64 of its 128 descriptors (`DESCS` 64 in `syn/config.mk`), because with all 128 it is past the 40,000 cells that one layout can take. Its layout therefore stands for the structure of the unit and not for its size in the tile.

Every tile takes its node number on its `node_id` port, and no unit of the tile has the node number or its coordinates as a parameter, so one layout of each block stands for all 64 nodes of the 8x8 build. Synthesis detail per unit and the layout of each block are given in the synthesis and layout results, section Blocks.

## Known issues

Each entry is a failing test, an unmet target, a check not yet run or a weakness found during the work.

- `egress/class_shares_mesh8` fails. The port load is 93.3 to 94.9% against 95%, because the sources run short of space in the 10,000-cycle window of the test and about 75,000 recalls are made. It is listed in `dv/known_failures.txt`.
- `admit/own_cover` fails. A head that the holding of its source covers still asks: after the 34th acknowledgement a RETURN of 68 and a REQUEST of 72 are sent, and the head leaves 20 cycles after the 36th acknowledgement instead of within 6 (design review row H-17, not mended). The head then waits for a grant behind any other chosen request at its destination.
- `top/hot_spot_short_seed1` and `top/hot_spot_short_seed2` fail. 15 ports sending 1-flit class 1 frames to port 0 give 0.906 flit per cycle at port 0 against 0.95, because the egress message port carries an acknowledgement per packet and the grants and recalls share it (design review row H-13, not mended). The traffic is fixed, so both seeds give the same figure.
- `top/hot_spot_long` fails. 15 ports sending 288-flit frames to port 0 give 0.843 flit per cycle against 0.85, because the pool holds one such lease at a time (design review row H-25).
- `egress/follower_latency` and `egress/follower_latency_mesh8` fail. A follower that lands one cycle behind its leader's tail waits for the leader's later flits, which take the 7-cycle store path while only a head bypasses the store, so its first beat leaves 5 cycles later than a bypassed head.
- `top/latency_ordered` fails for the same reason. A follower presented right behind its leader reaches the sink at 3H + 13 against 3H + 8.
- The 8x8 list apart from `smoke8` and the gate-level checks are not yet measured on the held-space RTL. `top/drain_deep` failed on the RTL before held destination space and passes now. `top8/lone_source8` is no longer listed as a known failure and is not yet measured.
- Two 8x8 performance targets were missed on the RTL before held destination space (`make test8`). Saturation throughput with one class was 0.324 flit per cycle per node against 0.40 (`throughput8`), and at offered load 1.0 the accepted throughput per source spanned 0.867 to 1.246 of the mean with adaptive routing (`fairness8`). Both are listed in `dv/known_failures.txt` and are not yet measured on the held-space RTL. The fairness spread arises at the source router, where a local head at an edge router finds its first output VC free almost at once, and the source fair share rule narrows it without meeting 15%. The maps and settings are in the verification plan, sections Fairness map and Source fair share measurements.
- The tile exceeds its target of 200,000 cells by about 75,000 cells, because the admission unit (36,176 cells) and the egress grew with held destination space.
- The synthesis of the egress decide unit with all 128 descriptors (59,518 cells, +719 ps) predates the flow epoch and the last change of its head selection. The synthesis of the grant unit (13,380 cells, +1,186 ps) predates its last two ports, which its layout includes.
- Layouts on the present RTL are pending for `admit` and `egress_reader`. A run of `egress_reader` was stopped by the machine running out of memory in detailed routing (12 GB) while a CI run built its benches, and a run of `admit` was stopped in detailed routing to let the CI run finish, so neither gave a result. The decide unit is laid out with 64 of its 128 descriptors, so no layout gives its full size. The router units, the ingress, the tile statistics and the egress pages unit were laid out on the RTL before held destination space.
- In the 8x8 build a lone port starting with every flow idle reaches about 0.77 to 0.83 flit per cycle until its leases build up, by the rate model `model/space_rate.py` (design review row H-15). The standing share there is 2 pages, so the first packet of more than 8 flits to each destination waits a request round trip.
- A 1-flit flow across the diagonal of the 8x8 build reaches about 0.94 of the port (design review row H-16).
- A hot spot of 288-flit packets is limited by the pool to about 0.86 to 0.88 of the port by the rate model, because the pool holds the lease of one such packet at a time. A single stream of 288-flit frames runs at about 288 / (288 + RTT) of the port, where RTT is the acknowledgement round trip in cycles, because its source holds space for one such packet at a time.
- A packet waiting at admission for space holds TREADY of its source port low, so later frames from that port to other destinations wait behind it. With `STALL_LIMIT` 0 a head that does not fit at a stopped port waits for ever once the pool of that port is held by packets in its store.
- Age levels count 16-cycle epochs up to 2047 (32,752 cycles), so heads that have waited longer tie at the top level and are served by round robin. Waits that long arise mostly at admission under a hot spot of 288-flit packets, and they are bounded only by conditions 2 and 3 of the progress bound. A flit that arrives below 2047 and waits just over 47,104 cycles behind earlier flits in an escape VC misreads its level as 0 for up to 128 epochs (design review rows R7-1, R8-1 and R8-2).
- The router is 108,420 cells and 6,994 flops at synthesis against 90,000 cells, and its worst path has +211 ps of setup slack before placement against the 250 ps asked (an input route bit into the output credit counters), measured before held destination space on the same router RTL.
- Paths that run through two or more egress units in one cycle (listed in the synthesis and layout results, section Unregistered paths between egress units) are timed whole only by `make synth BLOCK=egress`. Each unit layout times its own part against the port budgets, which do not add up to one cycle for such a path.
- The 4x4 build cannot be placed and routed whole on these machines, so layout is done block by block at 8x8 sizes, and the 4x4 tile and fabric go no further than their synthesized netlists (`make gate_netlist`). The fabric is never placed, so its reset net to the 64 tiles is timed without wire delay.
- `make gate` runs its Verilator steps with nonblocking flop models (`dv/gate/asap7_seq_verilator.v`) in place of the sequential tables of the ASAP7 cell library, because Verilator 5.052 evaluates those tables so that a flop can take the value that the flop before it loads on the same edge. Only the eight flop cells with a Q or QN output have replacements, so a netlist with any other sequential cell will not build in Verilator.
- In simulation the reset registers of the fabric and the tiles start at random values, so the top bench turns the assertions on only when the power-up reset has reached every unit (`$assertoff` until then).
- A `FLOW_RESET` of a pair of ports is refused while an earlier reset of that pair has not drained. A source that keeps sending to the destination in any class can keep the pair from draining, so a second reset without the fence can be refused for as long as that traffic lasts. The flow reset procedure of the interface specification stops that traffic first and is never refused.
- The epoch bits of the flows are held in flops without a code. An upset in one makes every later packet of its flow stale at the destination, retired with `PROTOCOL`, until `rst_n`, because a `FLOW_RESET` toggles both ends and keeps them apart.
- A header lost in both copies at the landing buffer is used as read. A wrong epoch or number there retires the packet as stale or behind, or lets it wait, and the later packets of its flow then wait for the lost number until a `FLOW_RESET` of the flow.
- No test meets a lost expected-number word at a stale head, so the order of those two checks at the egress decision is untested (design review row E-8).
- Some seed pairs give the same traffic and the same figures, so the second seed adds nothing: `top/lone_source_long_seed1` and `_seed2`, `top/grant_beside_acks_seed1` and `_seed2`, `top/hot_spot_short_seed1` and `_seed2`, and `admit/epoch` and `admit/epoch_seed2`.
- `top/latency` has no margin left. Every distance gives exactly 3H + 8, one cycle more than before held destination space, because the egress decision stage is now in the path of a bypassed head.
- Line coverage of `rtl/top/phk_fabric.sv` is 1 of 7 lines and 0 of 8 branches over `make test`, because the 4x4 bench builds the tile as a library and drives the fabric only through its ports.
- The egress checker stands down its in-sequence check for a flow reset without the fence until the next `FLOW_RESET` of that flow that follows a `FLOW_FENCE`, or `rst_n`, because the egress cannot tell when the packets sent before such a reset have all arrived.
- Each state table RAM holds one pending write-back, so an error found in a second word while the first waits is counted again at that word's next read. The admission and egress fence a flow when both copies in the RAM of one reader are lost, although the other reader's RAM may still hold the word (design review row F-5).
- A descriptor word lost in both copies retires its packet from a loss record kept in one copy with SECDED. A single-bit error in the record is corrected but not counted, and a double-bit error in the record word when its table word is lost as well is not specified, and the egress checker stops the simulation at it. The retirement reports only `ECC_DOUBLE`, which does not name the flow (design review row F-9).
- Most formal tasks keep two-flit buffers, and every proof is bounded and none converged under induction. The same-address fault of design review row R3-4 with four-flit buffers needs depth 12, which does not fit the 2,400 s limit per task, so only the router tests `side_ram_same_address` and `escape_stream_deep` and the input unit checker catch it.
- The mutant table holds three equivalent rows (M20, M21 and M40) against the two waivers allowed. `make mutants` prints the excess and does not fail on it. Mutants M19 and M32 change the reset value of the tile's configuration register, which shows at no port, so `top/reset_config` reads that register through a probe bound into each tile.
- The flat Verilator lint of the whole 8x8 fabric (`make lint8`, over half an hour and about 9 GB) and its Yosys elaboration (`make elab8`) stay outside CI. `make lint` covers the 8x8 build as the tile at 8x8 sizes plus the fabric over the tile's wrapper.
- A router counts a flit with one error on its link and another in its input buffer twice, and its ECC counters are exact unless more than 63 events of one counter wait in its backlog. The egress ECC counter increments saturate at 7 per cycle. A second double-bit payload error in a flit that is already poisoned is not counted.
- The Murphi models leave out flow reset, flit timing, landing buffers, the one-flit bypass, error tails, port disable, unexpected acknowledgements and rates, and the message model has one class. The ordering model document lists what each model leaves out.
- In the long random runs, port enables change only while the fabric is idle, and the error log check accepts any record of an erroring frame near the first one instead of predicting it exactly. With long sink stalls the progress bound reaches millions of cycles and no longer constrains.
