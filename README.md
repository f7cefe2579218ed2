# Pherkad-NoC

Pherkad-NoC is an on-die direct-network switching fabric in SystemVerilog. The 8x8 build joins 64 line-card ports and the 4x4 build joins 16, from the same RTL. Every mesh node is one tile with a five-port virtual-channel router, the AXI4-Stream ingress and egress of its port, the admission unit that numbers packets per flow, an egress reorder store that restores order per source and class, and one node of a narrow acknowledgement mesh. An APB block holds the configuration, the per-port counters, the error log and the interrupt.

```
              APB --> phk_csr --> configuration, counter reads, error log, irq
                         |
   +---------------------+-----------------------------------------------------+
   | phk_node, one per port (node n at x = n % MESH_X, y = n / MESH_X)          |
   |                                                                           |
 s_axis --> phk_ingress --> phk_admit --> +------------+ --> phk_egress --> m_axis
   |        frame checks,   sequence,     | phk_router |     landing buffers,   |
   |        error tails     mode, VC      | 5 ports    |     reorder store,     |
   |                           ^          | 8 VCs each |     discard            |
   |                           |          +------------+          |             |
   |                           |         E  W  N  S links          |             |
   |                           +------ phk_ack_router <------------+             |
   |                                   acknowledgement mesh                      |
   +-----------------------------------------------------------------------------+
```

## Features

- 256-bit flits, frames up to 9,216 bytes (288 flits), four traffic classes.
- Eight VCs per router port: per class an adaptive VC and a dimension-order escape VC, 16 flits each, with SECDED on every stored flit and the routing, ordering and flit-type fields kept as two independently checked copies.
- Minimal adaptive routing with lookahead route computation, choice between productive ports by free credits, an escape-channel rule that keeps the mesh deadlock-free, and a register mode that forces dimension order.
- A VC allocator that offers every free candidate output VC, and a separable request-grant-accept switch allocator with two iterations per slot, class 0 priority under a token bucket, weighted round robin for the other classes, and oldest-first selection by an age level that each sender puts on the link from a 12-bit birth epoch stamped at the ingress.
- A source fair share term in the birth stamp: a source that injects more than one flit per `FAIR.PERIOD`/16 cycles is stamped up to `FAIR.WINDOW` epochs later than its presentation, so it loses contests downstream, while a source at or below that rate keeps its presentation time, and routers cut back on escape VCs the part of a lead that is still ahead of the clock, so that packets of other sources queued behind a led packet pay at most what it has already waited.
- Input buffers that keep the side fields of only the three oldest unsent flits of each VC in registers, read ahead from a protected side RAM, so one VC can send a one-flit packet every cycle.
- In-order delivery per flow through three admission modes (open for a flow that has been idle, ordered on the escape network, reserved), so that a port streaming short frames to many flows keeps its rate, and an egress reorder store of 32 KiB per port with end-to-end reservations, which writes and reads one flit every cycle.
- Per-flow admission tables and the egress descriptor and expected-number tables held in RAM as SECDED words in two copies, with single errors corrected, double errors in one copy logged with their table, and the damaged copy written back so that a fault is counted once. A word lost in both copies fences its flow (tables 0, 1 and 4) or retires its packet with its store space returned (tables 2 and 3), and every other flow runs on.
- Ingress checks of destination, class, length, TKEEP, TLAST and idle gaps, with error tails for packets already in the mesh; egress stall timeout and port disable with discard at line rate.
- APB registers with an identity and a version register, per-port counters, first-error capture, sticky status, a maskable interrupt, and a fence command, a drain status per destination and a reset command that recover one fenced flow while the others run. The register map for software is `include/phk_regs.h`.

The ports, formats, ordering rules, error outcomes and registers are specified in `doc/interface.rst`. The microarchitecture is in `doc/design.rst`, the test plan in `doc/verification.rst`, the review findings in `doc/design_review.rst` and the ordering protocol models in `doc/ordering_model.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one module per file, with file lists per folder, `rtl/phk.f` for all of it and `rtl/fabric_4x4.f`, `rtl/fabric_8x8.f` for the two builds |
| `dv/` | unit and top-level testbenches, the test runner, formal proofs (`dv/formal`), the mutation scripts (`dv/mutants`) and the gate-level bench (`dv/gate`); `dv/tests/cases/` holds inputs the project writes |
| `doc/` | specification and design documents (reStructuredText) |
| `include/` | register header |
| `model/` | Murphi models of the ordering protocol |
| `syn/` | ASAP7 synthesis and place-and-route configuration, the elaboration check and `syn/results.rst` |

## Building and testing

The machine needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and make. The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

`.ci/run` starts the proofs on three cores, and lint and elaboration on one core each, beside the test step, then runs coverage and the mutants. It writes each step's log to `build/ci/`, prints each step's time, and ends with the sum of every step's `N passed, N failed`. Tests listed in `dv/known_failures.txt` and cover points listed in `dv/cover/known_misses.txt` are reported by name and not run or counted.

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
| `make pnr` | place and route of every block of the layout list (16 blocks, the router and the egress unit by unit), one at a time, each ending with the sign-off check `syn/signoff.py`, which also checks a drive and a load on every port; `BLOCK=` picks one |
| `make gate_netlist`, `make gate` | the 4x4 tile and fabric netlists, then the gate-level checks of `dv/gate/`: a flop chain bench on the cell models in both simulators, reset from X in Icarus on one tile netlist and on the fabric netlist around a model of the tile, and the smoke test in Verilator on the fabric netlist over the tile netlist (outside CI) |

Both top-level benches build the tile once as a Verilator library (`--lib-create`, file list `tile.f` in the bench folder) and the fabric and testbench over the wrapper that Verilator writes for it, which `dv/top8/tile_wrapper.py` reworks as described in `doc/verification.rst`. The 4x4 library is built with coverage. Verilator 5.052 compiles a parameterised hierarchical block into the top-level model again, so `--hierarchical` does not help here. A mutant in a tile unit rebuilds only the tile library on its copy and relinks the fabric objects of the product bench.

The runner starts the tests of a bench as soon as that bench is built, prints each test's wall time (`PASS top/trickle_sink 162 s`), and lets a simulation write its log line by line with a progress line every 20,000 cycles, so the log of a test stopped at the 600-second limit shows how far it ran. The last `.ci/run` on a fresh clone with an empty HOME took the times below on 8 cores, with one unit layout and the builds and simulations of other work beside it, so every step ran slower than on an idle machine.

| Step | Wall time | Result |
| --- | --- | --- |
| `make lint` (beside `make test`) | 1,181 s | pass |
| `make elab` (beside `make test`) | 1,059 s | pass |
| `make test` | 3,102 s | 324 passed, 0 failed |
| `make coverage` | 5 s | 98.9% of lines, 97.3% of branches, 77 checks pass |
| `make mutants` | 1,246 s | 27 killed, each by a test the product passes in the test step, 3 waived, each proved equivalent |
| `make formal` (three cores, beside the rest) | 1,834 s | 10 tasks pass |
| whole run | about 4,300 s (72 minutes) | 440 passed, 0 failed |

The slowest tests of that run were `top/fair_below_share` (324 s), `top/reset_edge_read` (257 s) and `top/dead_sink` (202 s), against the runner's limit of 600 s. Randomization in Verilator 5.052 runs z3 as a separate process, and every `randomize()` call is a round trip to it, so these tests spend more of their wall time waiting on a busy machine.

## Measured results

The figures below were measured by the make target named beside each. Targets are those of the specification. Rows marked "previous RTL" were measured before the admission tables moved to RAM and have not been run again.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Zero-load head latency, first beat in to first beat out, 4x4, 0 to 6 hops | at most 3H + 8 | 3H + 7 at every distance | `make test` (`top/latency`) |
| Router latency per hop | 3 cycles | 3 cycles for every head | `make test` (`router/latency`) |
| Egress bypass, first flit on the link to TVALID | 1 cycle | 1 cycle | `make test` (`egress/latency`) |
| One-flit packets through the egress | 1 flit per cycle in and out | 4,000 flits in 4,000 to 4,002 cycles, also in discard | `make test` (`egress/line_rate*`) |
| One-flit packets on one router VC | 1 flit per cycle | passes with 3 to 16 flits buffered | `make test` (`router/escape_stream_deep`) |
| One-flit heads through the admission unit | 1 head per cycle | 6,000 heads in 6,035 cycles | `make test` (`admit/busy_flows*`) |
| Single-flow stream, 2-flit and 20-flit frames, 4x4 | 0.90 flit per cycle (test threshold) | 0.970 and 0.996 | `make test` (`top/stream`) |
| Lone source, 4x4, every sink ready, class 1 frames of full beats, each case starting with its flows idle | 0.90 flit per cycle in every phase (the stream threshold) | seeds 1 and 2 (sources 0 and 13): 1-, 2- and 4-flit frames to uniform destinations 0.927 to 0.963, 0.936 to 0.988 and 0.975 to 0.996; 1-flit frames to the own port in random classes 0.984 to 0.989; bursts of four 1- to 8-flit frames in two classes to one port 0.976 to 0.982, to two ports in one class 0.971 to 0.972, in one flow 0.989 to 0.990 (before the idle condition of the open rule 0.368, 0.593, 0.810, 0.371, 0.443, 0.425 and 0.986 on the first seed) | `make test` (`top/lone_source_*`) |
| Lone source, 8x8, node 0, as the 4x4 row | 0.90 flit per cycle in every phase | fails in one phase: 1-, 2- and 4-flit frames to uniform destinations 0.837, 1.000 and 0.960, own port 0.980, bursts 0.969 to 1.000 (with the 128-cycle idle period of the 4x4 build 0.492, 0.766 and 0.889) | `make test8` (`top8/lone_source8`, known failing) |
| Flow of a source whose local class 1 escape VC is stalled behind a stopped sink, 4x4, one frame to another port every 64 cycles | delivered, not held behind the stalled VC | 51 of 51 frames delivered by cycle 3,612 with a worst delay of 12 cycles, while the stopped port entered discard at cycle 4,113 (before the escape stall rule a frame was still undelivered then) | `make test` (`top/escape_stall_open*`) |
| Flow reset without the fence, 4x4, written four times under load, four seeds | other flows of the source and of the fabric delivered once, in order and within the progress bound, TREADY of the source port not held | passes on four seeds (before the fix TREADY of port 11 stayed low from cycle 1,217 to 44,608 on the first seed) | `make test` (`top/flow_reset_unfenced_*`, `admit/reset_unfenced_*`) |
| One-flit packets cut by a port disable or a stall entry | every packet counted once, as delivered or discarded | 90 top-level trials and 60 egress trials each for disable and stall pass (before the fix 10 of 60 egress disable trials counted a delivered packet as discarded too) | `make test` (`top/disable_count`, `egress/one_flit_*`) |
| `FAIR` written under saturation, 4x4 | stamps and lead as Source fair share gives them | 0x00080FFF to 0x00100FFF, to 0x00400008, to 0x00080010, and 0x00200FFF to 0x001F0FFF pass, every head stamp matched (before the fix the lead grew to 4,048 where the rule gives 4,096) | `make test` (`top/fair_change_*`, `admit/fair_*`) |
| Zero-load head latency of ordered heads, 4x4, 0 to 6 hops | at most 3H + 8 | 3H + 7 at every distance (256 second frames of a flow, each sent ordered 4 cycles after the acknowledgement of the first), with the acknowledgement back at the source 6 + 5H cycles after the first head left | `make test` (`top/latency_ordered`) |
| Class shares at a port fed by every other source, 4x4, one class per source, over 9,400 flits (100 times W + 2L, L = 39) | class 0 at most its rate plus burst plus L and its weighted share of the rest, each class c > 0 at least (1 - C0_RATE/256) w_c / W of the flits less W + 2L | reset values: 4,120, 1,755, 1,750 and 1,775 flits against at most 4,189.8 and at least 1,668.5; `C0_RATE` 96, weights 2, 8, 4, 2: 4,244, 2,981, 1,464 and 711 against at most 4,321.5 and at least 2,843.5, 1,374.8 and 640.4 | `make test` (`top/hotspot_class0`) |
| Class 0 profile at a loaded egress port, `C0_RATE` 128, `C0_BURST` 64, weights 1 and 7 | class 0 floor of the interface specification | 5,587 of 10,000 flits against 5,539 | `make test` (`egress/class0_profile`) |
| Class 1 to 3 floor with `C0_BURST` 1000 | floor of the interface specification with the burst and reserved terms | 1,862, 1,865 and 1,878 flits against 1,521 | `make test` (`egress/class_shares_burst`) |
| Constrained-random runs, 4x4, 3,400 frames offered per seed over four phases | every packet delivered once and in order within the progress bound, counters and error log as the model | 4 of 4 seeds pass (two with 1% malformed frames), 31,913 to 36,018 cycles and 3,099 to 3,196 frames delivered per seed | `make test` (`top/random_long_*`) |
| Configuration changes under traffic, 4x4, 2,400 frames per seed over three phases | frames to a disabled port dropped at the ingress and counted, packets in flight to it discarded with their numbers retired, no good packet between other ports lost or reordered, the progress bound under the old and new arbitration settings | 3 of 3 seeds pass (one with 1% malformed frames); per run 278 to 485 frames to toggled ports delivered whole, 4 to 6 cut and 38 to 95 retired, 5 to 10 frames met an enable write | `make test` (`top/random_modes_*`) |
| Source fair share stamps on the link from the admission unit, 4x4 | stamps as the interface specification gives them, a source below its share stamped with its presentation time | `fair_off`: 3,954 heads with their presentation epoch; `fair_saturate_alone`: 1,087 of 1,102 heads at the window, largest lead 31 epochs of 32, 24 earlier heads of the saturating source rank below a later head of another; `fair_below_share`: every one of 60 heads of the slow source with its presentation epoch in both halves, its mean latency 54.6 cycles with the rule on against 64.6 off | `make test` (`top/fair_*`) |
| Packets retired in one discard, 4x4, ten flows to a dead sink | consecutive within each flow | passes, 88 of 175 packets retired | `make test` (`top/dead_flows`) |
| Reserved packet overtaking its held open predecessor across one discard period, 4x4 | delivered after its predecessor | passes with the reserved packet landing during discard and with it in its slot at entry, and a probe of the egress landing unit shows the reserved head landing first (cycles 1,088 and 777) and the open head after it (1,794 and 1,894) | `make test` (`top/reserved_overtake_discard`, `top/reserved_overtake_slot`) |
| State table error in one copy, 4x4, each of the eight state table RAMs | one fault counted once | passes for a single-bit and a double-bit error in one copy, the word read twice before its next write in two of the RAMs | `make test` (`top/state_scrub`) |
| Two error kinds in one cycle | every kind sets its status bit, one capture | passes: a single-bit and a double-bit error found by one state table read (`top/state_two_kinds`), two router checks (`router/ecc_two_kinds_*`) and two ingress checks on one beat (`ingress/two_checks`) | `make test` |
| State table word lost in both copies, 4x4, tables 0 to 4 | tables 0, 1 and 4: flow fenced, no packet twice, out of order or silently lost, other flows unaffected, `FLOW_RESET` restarts the flow; tables 2 and 3: the packet retired and counted, no fence, other flows unaffected | passes in eight cases (`top/state_lost_*`): at the source 1 or 2 packets delivered and 4 or 5 frames dropped and counted, at the destination 1 delivered and 6 retired, three frames after the reset; another flow of the source or to the port took 519 to 552 cycles against 519 to 544 without the fault; for tables 2 and 3 the packet is retired and 4 later packets of its flow are delivered, the other flow taking 541 and 542 cycles against 544 and 548 (a rate the test prints but does not judge for these tables) | `make test` (`top/state_lost_*`) |
| 1% malformed frames, 4x4 | no good packet lost or reordered | passes (`malformed_random`, two seeds, 640 frames each) | `make test` |
| Zero-load head latency, 8x8, 0 to 14 hops | at most 3H + 8 | 3H + 7 at every distance (256 frames of 1 to 4 flits) | `make test8` (`top8/latency8`) |
| Saturation throughput, 8x8, one class, uniform destinations, 1 to 39 flits | at least 0.40 flit per cycle per node | with the source fair share rule at its reset values: 0.317, 0.324 and 0.324 at offered 0.4, 0.5 and 1.0 (10,000-cycle window at 1.0); the four-class mix 0.377, 0.403 and 0.403 (on the RTL before the idle condition of the open rule 0.325 at 1.0 and 0.408 for the mix) | `make test8` (`top8/throughput8`, known failing) |
| Fairness at offered load 1.0, 8x8 | every source within 15% of the mean | over 40,000 cycles with the source fair share rule at its reset values: adaptive 0.867 to 1.246 of the mean, dimension order beside it 0.904 to 1.109, length sampling alone 0.995 to 1.008, every source but the four corners (1.193 to 1.246) within 0.867 to 1.142 (on the RTL before the idle condition of the open rule adaptive 0.870 to 1.315; before the fair share rule adaptive 0.841 to 1.324, dimension order 0.877 to 1.178) | `make test8` (`top8/fairness8`, known failing) |
| Far-source hot spot, 8x8, 63 sources in class 1 to port 0 | every source within 15% of the mean | with the source fair share rule at its reset values, which were not set on this case: adaptive 0.882 to 1.071, dimension order 0.882 to 1.134 (14 to 18 frames per source in the 20,000-cycle window, so one frame is 0.063 of the mean; on the RTL before the idle condition of the open rule adaptive 0.882 to 1.135) | `make test8` (`top8/hotspot_far8`) |
| Class shares at a port fed by every other source, 8x8 | as the 4x4 row | reset values: 4,126, 1,738, 1,764 and 1,772 flits against at most 4,189.8 and at least 1,668.5; `C0_RATE` 96, weights 2, 8, 4, 2: 4,223, 2,932, 1,489 and 756 against at most 4,321.5 and at least 2,843.5, 1,374.8 and 640.4 | `make test8` (`top8/hotspot_class0_8`) |
| 1% malformed frames, 8x8, good-packet throughput | no good packet lost or reordered, fall at most the share of port cycles of bad frames | RTL before this round's admission and egress changes, summed over 27 seed pairs (seeds 6 to 32): fall 0.0041 of the all-good rate against a share of 0.0063, spread of the sum 0.0015; single pairs range from -0.0134 to 0.0202 | `make test8` (`top8/malformed_load8_part*`, then `dv/top8/malformed_sum.py`) |
| Corner cases, 8x8 | as in the 4x4 build | previous RTL: truncated wormhole, double-bit head in a router buffer, full store with escape, disable in flight, trickling sink and two ackers pass | `make test8` |
| Line and branch coverage of `rtl/` over `make test` | 90% each | 98.9% of lines and 97.3% of branches, all 77 cover points hit | `make coverage` |
| Router synthesis, 8x8 sizes, ASAP7 slow corner, before placement | at most 90,000 cells and 7,000 flops, 250 ps of setup slack in every path group | with the escape bound of the fair share rule: 108,420 cells (40 macros), 6,994 flops, +211 ps at WC (an input route bit into the output credit counters and an output arbiter pointer, +1,310 ps at BC); the same flow gave 108,058 cells, 6,930 flops and +214 ps on the RTL before the rule, and 107,586 cells, 6,994 flops and +155 ps on the first form of the bound (one epoch later, cut over 128 epochs) | `make synth BLOCK=router` |
| Egress synthesis, 8x8 sizes, ASAP7 slow corner, before placement | at most 80,000 cells and 10,000 flops, 250 ps in every path group | 80,661 cells (62 macros), 8,880 flops, +441 ps (writer state into a descriptor macro write data pin) with the egress units joined through interfaces; the decide unit alone is 31,763 cells at +382 ps | `make synth BLOCK=egress`, `make synth BLOCK=egress_decide` |
| Admission synthesis, 8x8 sizes, ASAP7 slow corner, before placement | at most 18,298 cells (the figure of the last tile run), 250 ps in every path group | tile run on the RTL with the idle condition of the open rule and the flow reset mend, before the escape stall counters: 23,675 cells (16 macros), 3,417 registers, +812 ps into the unit; the unit alone on the RTL with the flow reset mend and before the idle condition 20,917 cells, 2,905 registers, +742 ps; 19,218 cells, 2,631 flops and +869 ps with the fair share lead counter before both | `make synth BLOCK=admit` |
| Tile synthesis, 8x8 sizes, before placement | at most 200,000 cells, 250 ps in every unit | on the RTL with the registered reset and the block constraints with drive and load, before the escape stall counters of the admission unit: 230,430 cells (118 macros), 22,116 registers, over its budget; router 107,493 cells, egress 82,816, admission 23,675, ingress 8,777, tile statistics 5,212, acknowledgement router 1,904, other 553; WC setup +149 ps (a link input through the switch allocator into an output arbiter pointer), every other unit above +500 ps, `rst_n` into the seven tile reset registers timed with +2,154 ps or more | `make synth` |
| 8x8 design, 64 tiles and the fabric with the register block, before placement | synthesized and timed | same run: 14,760,324 cells composed (64 tiles of 230,430 and 12,804 in the fabric logic, 835 registers), worst setup +149 ps at WC in the tile; the fabric, timed over liberty models of the tile, +231 ps at WC on a tile-to-tile link with `rst_n`, the fabric reset register and the port gating timed among its paths, hold -50 ps at WC and -73 ps at BC before placement on line-card inputs wired into the tiles | `make synth` |
| Gate level, 4x4 tile netlist (207,359 cells) with the ASAP7 cell models and the project's macro models | leaves reset from X with every control output known, and passes one top-level test | on the present RTL with the reset registers of the fabric and the tiles: the flop chain bench passes on the cell models in Icarus and Verilator (200 cycles, 0 errors); reset from X in Icarus: 10 control outputs of one tile netlist known and idle in the 64 cycles after reset (its neighbours and register block driven by the bench), and `pready`, `pslverr`, `irq` and the port handshakes of the fabric netlist (4,550 cells) known around a model of the tile, 0 errors; smoke test in Verilator on the fabric netlist with 16 tile netlist instances: 6 frames in order, 0 errors, 37 cycles after reset, with nonblocking flop models in place of the library flop tables | `make gate_netlist`, `make gate` |
| Place and route, 8x8 sizes, on the present RTL and the block constraints with a drive and a load on every port, 12 blocks: router output (east port, with the stand-in multiplexer now kept), input (one port) and crossbar, ingress, acknowledgement router, tile statistics, admission unit, and the egress landing, reader, descriptor, writer and output units | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | all 12 pass, each on its first attempt on these constraints, every net routed with 0 violations: router output 4,568 cells, WC +589/+73 ps, BC +1,487/+26 ps; router input 11,193 cells, +642/+85, +1,362/+14; crossbar 17,301 cells, +1,197/+132, +1,700/+41; ingress 9,811 cells, +683/+77, +1,517/+28; acknowledgement router 2,343 cells, +1,318/+79, +1,812/+38; tile statistics 5,772 cells, +955/+70, +1,650/+35; admission 27,921 cells (16 macros), +234/+69, +1,198/+25; egress landing 15,598 cells, +634/+76, +1,363/0; reader 1,452 cells, +870/+66, +1,471/+10; descriptor 4,230 cells (7 macros), +1,009/+45, +1,513/+7; writer 2,903 cells, +952/+105, +1,494/+28; output stage 9,346 cells, +1,019/+47, +1,531/+24 (setup/hold, WC then BC) | `make pnr BLOCK=<block>` |
| Place and route of the egress decide unit, 8x8 sizes, on the present RTL and constraints | as above | passes: 33,741 cells (8 macros), every net routed with 0 violations, WC +62/+42 ps, BC +1,097/+23 ps, 12.6 GB peak, with the machine shared only with engineering builds (the two runs before it were stopped in detailed routing when the machine ran out of memory) | `make pnr BLOCK=egress_decide` |
| Place and route of the allocators, 8x8 sizes, on the present RTL and constraints | as above | passes on the first attempt: 32,151 cells, every net routed with 0 violations, WC +5/+101 ps, BC +1,045/+51 ps (worst WC setup from `in_matched_q` of the switch allocator into the `first_escape` output) | `make pnr BLOCK=router_alloc` |
| Place and route of the register block, 8x8 sizes, on the present RTL and constraints | as above | passes on the first attempt: 19,276 cells, every net routed with 0 violations, WC +824/+74 ps, BC +1,520/+20 ps | `make pnr BLOCK=csr` |
| Place and route of the egress pages unit, 8x8 sizes, on the present RTL and constraints | as above | passes on the first attempt: 19,510 cells, every net routed with 0 violations, WC +649/+45 ps, BC +1,335/+22 ps | `make pnr BLOCK=egress_pages` |
| Router bounded proofs (one class, two VCs) | no loss, duplication or interleaving within a VC, and every flit drains | 10 tasks pass: with two-deep buffers `links` at depth 13 (180 s), `routes` 12 (209 s), `progress` 12 (23 s), `order` 11 (162 s), `packets` 10 (69 s), `framing` 10 (335 s) and `cover` 10 (95 s), and with four-deep buffers `deep_links` (167 s), `deep_packets` (821 s) and `deep_cover` (759 s) at depth 11, in the last `.ci/run`; none converges under induction | `make formal` |
| Deliberate test bugs | 30 rows caught, at most two waivers | missed: 27 of 30 killed and three waived, each of the three proved equivalent. M21 was proved equivalent with SymbiYosys (signal correspondence, no depth bound) in 21 s on a 2x2 miter of the admission unit, with both controls failing, and the same proof passes at 4x4 and 8x8 sizes. The five egress rows were killed again on the egress units joined through interfaces. M39 was killed by `router/random_seed1` in 308 s and M20 proved equivalent again with eqy in 256 s, and M40 was proved equivalent with SymbiYosys in 37 s with both controls failing, on the RTL before the fair share rule. `make mutants` ran whole in the last `.ci/run` on the present RTL: 27 killed, each by a test that passed in its test step, and M20, M21 and M40 proved equivalent again | `make mutants` (`dv/mutants/run.py --row` for the single rows) |
| Ordering protocol models | no error or deadlock, and the packets of a flow retired in one discard period consecutive | message model 3,632,692 states (277 s on two threads, with the idle condition of the open rule chosen freely), pipeline model 144,884 states, both clean (the pipeline model keeps the admission timing before its stage register) | `make model` |

Every tile takes its node number on its `node_id` port, and no unit of the tile has the node number or its coordinates as a parameter, so one layout of each block stands for all 64 nodes of the 8x8 build. The blocks that use the node number (the ingress, the acknowledgement router, the egress decide and reader units and the router output units) are laid out with `node_id` as a port. Synthesis detail per unit and per pipeline stage and the layout of each block are in `syn/results.rst`.

## Known issues

Each line is a failing test, an unmet target, a check not yet run or a weakness found during the work.
- Two 8x8 performance targets are missed (`make test8`). Saturation throughput with one class is 0.324 flit per cycle per node against 0.40 (`throughput8`, four classes 0.403), and over 40,000 cycles at offered load 1.0 the accepted throughput per source spans 0.867 to 1.246 of the mean with adaptive routing (`fairness8`) and 0.904 to 1.109 with dimension order, where length sampling alone accounts for 0.995 to 1.008, both with the source fair share rule at its reset values. Earlier attempts are in design review rows DR-7 and R6-1 to R6-4. A router with input buffers shared by the eight VCs of a port, the pool tracked at every sender including the admission unit, every escape VC held to 16 words of its receiver, a 14-bit birth epoch of 32-cycle epochs and its units joined through interfaces was built and passes the router, admission and 4x4 top-level suites (with the discard rule fix), but it is not part of the design. It reaches 0.366 flit per cycle per node (four classes 0.416) and a spread of 0.784 to 1.229 (dimension order 0.817 to 1.283) at 8x8, short of both targets, and `make synth BLOCK=router` gives 163,620 cells, 10,847 flops and -1,053 ps of setup slack at the slow corner (the pool tracker's room update after the first allocation iteration), against 101,662 cells, 7,000 flops and a positive margin for the router here. Its formal task `deep_packets` did not finish depth 11 in 2,400 s.
- The fairness spread arises at the source router. Before the fair share rule every edge source was above the mean (1.017 to 1.324) and the ring next to the edge lowest (0.841 to 0.958), because a local head at an edge column router finds its first output VC free almost at once (0.4 to 8.3 cycles per head in a 6,000-cycle window, against 14 to 32 inside the edge), and the age already decided 87% of the contests that local ports lose. Two changes of the switch decision did not help and are not part of the design (0.831 to 1.316 and 0.811 to 1.265). The source fair share rule stamps a source that sends more than one flit per `FAIR.PERIOD`/16 cycles up to `FAIR.WINDOW` epochs later. It was tried in two forms, each missing 15%. With the stamp taken from the send cycle the spread was 0.862 to 1.160, but a head held at admission lost the age of its wait, `hotspot_far8` left its limit (0.882 to 1.197) and a stamp could pass the progress bound. With the stamp taken from the presentation cycle, which is the design, it was 0.871 to 1.185 without the escape bound of the routers, and the design with the bound gave 0.870 to 1.315 (every source within 0.870 to 1.125 except the four corners, 1.199 to 1.315) before the idle condition of the open rule, and gives 0.867 to 1.246 with it (every source within 0.867 to 1.142 except the four corners, 1.193 to 1.246). The bound is kept, because without it the packets of other sources queued behind a led packet in an escape VC pay its lead. The maps and the settings tried are in the verification plan, sections Fairness map and Source fair share measurements.
- `hotspot_far8` delivers only 14 to 18 frames per source in its 20,000-cycle window, so one frame moves a source by 0.063 of the mean and the verdict has little resolution (a 100,000-cycle window gave 0.983 to 1.033). Per-source spreads at saturation depend on the window: the same fairness seed gives 0.666 to 1.445 over 6,000 cycles and 0.841 to 1.324 over 40,000.
- Age levels count 16-cycle epochs up to 2047 (32,752 cycles), so heads that have waited longer tie at the top level and are served by round robin. A flit granted at level 2047 is sent on with a stand-in birth that reads 2047 at the next input, and every later flit of its packet is held at 2047 and sent the same way, so a packet that reached the top level keeps it at every later router (design review rows R7-1 and R8-1). A flit that arrives at 2047 keeps it however long it waits in its VC, because its side RAM word carries its arrival level (design review row R8-2). A flit that arrives below 2047 misreads only when its age reaches 3,968 epochs (5,120 after an arrival at 1024 or more) while it is held in the side RAM, three or more places behind its front, which takes a wait of just over 47,104 cycles behind earlier flits in an escape VC or behind a stalled body. It then reads 0 for up to 128 epochs and ranks as if it had waited 4,096 epochs less. The band of 128 epochs that reads 0 holds births that lead the clock by the fair share lead and the hop charges, up to 92 epochs in the 8x8 build. With the hot spot of 288-flit packets from 63 sources in every class, classes 1 to 3 receive 0.1875 of the port with the reset values and wait up to 96,768 cycles, so most of their heads tie at 2047, and such waits are bounded only by conditions 2 and 3 of the progress bound. `top8/bound_hotspot8` and `top8/bound_hotspot_mixed8` pass on the present RTL (run alone with the runner of `make test8`, 373 s and 384 s), with every one of 314 and 308 packets within its bound (closest 0.227 and 0.322 of it, longest waits 29,629 and 40,930 cycles, spreads 0.670 to 1.340 and 0.345 to 2.413 of the mean, printed and not judged), the same figures as on the RTL before the stand-in birth, because their longest waits stay below the 65,008 cycles from which the stand-in changed a level on that RTL (63,472 with the band of 128 epochs). On the fair share RTL they pass again (every one of 314 and 308 packets within its bound, closest 0.225 and 0.313, longest waits 29,629 and 40,930 cycles, spreads 0.670 to 1.340 and 0.345 to 2.413). The age order is tested in the router bench (`tier_age_long_wait`, `tier_age_hot_spot`, `tier_age_top_hold`, `tier_age_top_next` for a head that crosses two routers past the zero band and the wrap, and `tier_age_top_body` for the body flits behind such a head, and `tier_age_top_escape`, `tier_age_escape_place`, `tier_age_escape_limit`, `tier_age_escape_limit_high`, `tier_age_top_edge`, `tier_age_escape_boundary` and `tier_age_escape_boundary_high` for flits that wait behind earlier packets in an escape VC).
- With the escape bound of the fair share rule the router is 108,420 cells and 6,994 flops at synthesis, 362 cells over the 108,058 before the rule, and its worst path has 211 ps of slack before placement against the 250 ps asked (an input route bit into the output credit counters, which does not pass through the bound). The first form of the bound gave 107,586 cells and +155 ps on a path that did not pass through it either. The admission unit is 19,218 cells with the lead counter, 920 over the 18,298 of the last tile run, and its 9-by-12-bit charge product is the largest single part of the growth.
- Before the fair share rule the router was 108,058 cells at synthesis, above its 90,000 and 1,313 cells above the 106,745 that are 5% over the 101,662 of the RTL with the 9-bit birth epoch (its flops, 6,930, meet their 7,000). The escape VC age fix alone gave 109,721 cells. Cuts in the switch allocator's arbiters (pair sharing in the age arbiter, one class pick, a reset value that lets synthesis drop a pointer bit) and the removal of the interface copies brought that to 107,733 cells and 6,925 flops, and the fix of design review row R9-3 added 325 cells and 5 flops. Its worst path (a header bit of an arriving head, through the check of header copy a and the first allocation iteration, into an output arbiter pointer) has 214 ps of slack before placement, below the 250 ps asked, and the output credit counters have 215 ps. Hold before placement is -145 ps at both corners from `in_vc[0]` into a buffer macro address pin, which is left to clock tree synthesis and hold repair.
- The idle condition of the open rule keeps two bits per flow in flops (512 in the 8x8 admission unit) and a 7-bit escape stall counter per class. In the 8x8 build a lone source that starts each 1,200-flit phase with its 63 flows idle reaches 0.837 flit per cycle with 1-flit frames, against 0.90 (`top8/lone_source8`, known failing), because the first packets of each idle flow go open, the second reserved and a third within the round trip waits, holding TREADY. With 2- and 4-flit frames it reaches 1.000 and 0.960, and the 4x4 cases of `top/lone_source` pass. On the rule `throughput8` gives 0.324 flit per cycle per node against 0.325 before it and `fairness8` a spread of 0.867 to 1.246 against 0.870 to 1.315, and `latency8`, `hotspot_far8` and `hotspot_class0_8` pass.
- In the 4x4 build a lone source that sends 1-flit frames of full beats back to back to the 15 other ports in random classes (60 flows, every one idle at the start) takes 0.846 flit per cycle at node 1 (seed 335) and 0.838 at node 8 (seed 334), against 0.90 (`top/lone_source_classes_seed1` and `_seed2`, known failing). As in the 8x8 case, the first packet of an idle flow goes open, a second within the round trip goes reserved, and the reservation is held per destination for all four classes, so a further packet to that destination waits. Node 1 sends 137 of the 1,200 packets open, 33 reserved and 1,030 ordered, and 12 wait at admission with TREADY low. With 2-flit frames the two nodes reach 0.923 and 0.957. The figure depends on the flows drawn, and over ten runs of nodes 1, 2, 4 and 8 it spans 0.838 to 0.943, with two runs passing.
- `make gate` runs its Verilator steps with nonblocking flop models (`dv/gate/asap7_seq_verilator.v`) in place of the sequential tables of the ASAP7 cell library, because Verilator 5.052 evaluates those tables so that a flop can take the value that the flop before it loads on the same edge. The flop chain bench passes on the library models in Icarus and on the replacements in Verilator, and fails on the library models in Verilator (1,360 errors). With the library models, the smoke test on the present netlists fails with 4 beats whose TUSER differs and changes with the initial state seed, and with the replacements it passes. Only the eight flop cells with a Q or QN output have replacements. That covers the present netlists, whose flops are all `DFFHQx4_ASAP7_75t_R` with no latch or clock gate, but a netlist with any other sequential cell will not build in Verilator.
- The tile misses its cell budget. `make synth` on the RTL with the registered reset, before the escape stall counters of the admission unit, gives the tile at 230,430 cells against 200,000 (118 macros, 22,116 registers): router 107,493, egress 82,816 (above its own 80,000), admission 23,675, ingress 8,777, tile statistics 5,212, acknowledgement router 1,904, other 553. The admission unit grew by 5,377 cells over the 18,298 of the last tile run, from the flow reset mend (256 owed flags) and the idle record of the open rule (512 flags). The router has +149 ps of WC setup slack in the tile run, with the drive and load of the block constraints on the tile ports, below the 250 ps asked (+211 ps alone before them), and every other unit keeps +505 ps or more. Hold is -108 ps at WC and -127 ps at BC before placement, from a link input straight into a router buffer macro data pin, which is left to clock tree synthesis and hold repair. The fabric logic is 12,804 cells with 835 registers and +231 ps of WC setup slack on a tile-to-tile link, so the composed 64-node design is 14,760,324 cells. The tile timing was repeated on the synthesized netlist after the clock port of the tile and the fabric was given an input transition in place of a driving cell, which had put a clock tree path of about 21 ns into the tile model and failed the fabric by 20 ns; the node figures were the same.
- Place and route (`make pnr`) passes for all sixteen blocks on the present RTL and the block constraints with a drive and a load on every port, fifteen of them on their first attempt on these constraints, among them the admission unit, which missed BC hold by 2 ps on the constraints before them. The egress decide unit passed on its third run on these constraints, after two runs were stopped in detailed routing when the shared machine ran out of memory. It needs about 12.6 GB. The drive cost the router output and input units 176 ps and 242 ps of WC setup against their earlier layouts, on their flit inputs. Ten of the twelve (all but the admission unit and the egress reader) ran on the RTL before the `whole` bit of the egress ready entry and before the admission changes, neither of which they hold or read. The router unit wrappers in `syn/flat` are built on the unit interfaces of the router, and every wrapper is linted by `make lint`.
- Paths that run through two or more egress units in one cycle (listed in `syn/results.rst`) are timed whole only by `make synth BLOCK=egress`. Each unit layout times its own part against the port budgets, which do not add up to one cycle for such a path. The 20 ps skew allowance on every port also leaves a wire from an input straight to an output at -40 ps of hold before repair, so such wires get hold buffers (713 in the egress decide unit, and every output bit of the router crossbar will need them).
- The 4x4 build cannot be placed and routed whole on these machines. It is 16 tiles of about 204,000 cells (204,006 in the tile netlist), about 3.3 million cells, while a 60,000-cell ASAP7 run already takes about 18 GB of the machine's 24. Layout is therefore done block by block at 8x8 sizes, and the 4x4 tile and fabric go no further than their synthesized netlists (`make gate_netlist`).
- The fabric is timed in OpenSTA over a liberty model of the tile that the tile's timing step writes, about 12 minutes per corner beside other runs. The fabric is never placed, so its reset net from the fabric reset register to the 64 tiles is timed without wire delay.
- In simulation the reset registers of the fabric and the tiles start at random values like every other register, so a unit can run on its power-up state for the first edges before the power-up reset reaches it. The top bench therefore turns the assertions on only when the power-up reset has reached every unit (`$assertoff` until then).
- The egress checker stands down its in-sequence check for a flow reset without the fence until the next `FLOW_RESET` of that flow that follows a `FLOW_FENCE`, or `rst_n`, because the egress cannot tell when the packets sent before such a reset have all arrived. The admission checker keeps its checks on and predicts the `PROTOCOL` reports, and stops checking the mode of a flow reset with packets outstanding until it drains.
- The one-edge reset gating of the router and tile statistics checkers (`one_accept_per_slot`, `one_grant_per_slot`, `answer_follows_request`) has no test that fails without it, because the state those checks compare is itself reset. The FIFO and skid checkers needed no change, and their tests (`prim/fifo_reset_edge`, `prim/skid_reset_edge`) pass on the old and the new checkers alike.
- Review rows M-3 and M-4 of the mode rule have no test of their own: the counter test of the idle record after `rst_n` and a fenced reset, and an 8x8 case with 255 ordered packets and one reserved packet outstanding.
- Reset from X is checked in Icarus on one tile netlist, with the bench driving its neighbours and the register block, and on the fabric netlist around a model of the tile, not on the 16-tile netlist fabric: Icarus needs 1.64 GB per tile netlist to compile it, about 26.6 GB for the fabric, and about 11 GB to run it. The smoke test runs in Verilator over the tile netlist built once as a library, not in Icarus, for the same reason (16 tile instances in one Verilator model passed 10 GB).
- Each state table RAM holds one pending write-back, so an error found in a second word while the first waits is counted again at that word's next read. The write-back adds a path from the egress decision into the write-back register of the expected-number RAMs, which the tile run above times at +436 ps or more. The admission reservation flags stay in flops, because a flag per destination in RAM would still need a valid bit per destination in flops.
- A word lost in both copies fences its flow at the source (tables 0 and 1) or at the destination (table 4, read for a reserved head) until software writes `FLOW_RESET`. Software fences the flow at its source with `FLOW_FENCE` and resets it once the bit of its destination in the source's `DRAINED` word reads 1 (design review row F-2). That status is kept per destination at the source, so the other classes from the source to that destination must be stopped while the flow drains. The procedure is tested in the admission and register benches (`admit/drain_*`, `csr/*`) and at the top level (`top/state_drain_*`), for flows fenced at the source and at the destination while every other source sends. A second fence start in one cycle at the admission unit is reported a cycle late, and when a head and an acknowledgement both start fences in each of two consecutive cycles, the start of the second acknowledgement is not reported and its flow is named by its next dropped frame (row F-4, now specified). The drain counts add about 6,100 cells and 716 flops to the admission unit (`make synth BLOCK=admit`, 20,069 cells against 13,925), which would take the tile past its 200,000-cell target, and `make synth BLOCK=node` has not been run again. The admission and egress fence a flow when both copies in the RAM of one reader are lost, although the other reader's RAM may still hold the word (row F-5). The specification now states this rule, and a second read from the other reader's RAM before the fence is not built.
- A descriptor word (table 2 or 3) lost in both copies retires its packet unread and returns its pages from a loss record (row F-1). The record is kept in RAM with SECDED in one copy (three more macros in the 8x8 build), and a single-bit error in it is corrected but not counted. A double-bit error in the record word when its table word is lost as well is not specified, because three copies of one descriptor are then damaged, and the egress checker stops the simulation at it. Every state table RAM keeps the value of a read that meets a pending write-back in a register of the word width. The egress has not been synthesized since these changes, so its flop count in the results table predates them. A lost progress word holds the reader for one cycle per page of its packet, up to 72 cycles. The egress bench (`egress/lost_*`, `egress/lost_landing_*`) retires such packets with their tail still on the link, also with the writer's last progress word arriving in the first cycle of the walk, and delivers the packet when the progress word is written in the cycle of the take (row F-11). The retirement reports only `ECC_DOUBLE`, which does not name the flow, also where the source and class are known (row F-9).
- The cycle-level Murphi model lets its sources see the egress decision of the same cycle. The admission unit sees acknowledgements a cycle later through its stage register, and that a later view can only remove sends is argued in the ordering model document, not checked by a model.
- The egress class tiers act per packet. The class 0 floor of the interface specification holds only while `C0_BURST` is at least L + C0_RATE/256 (L + 4) and no reserved packet is sent, and it is not proven for a head chosen in the cycle after a class 0 charge. The floor of classes 1 to 3 carries a term R_c for reserved packets charged before they are sent, up to 720 flits in the 4x4 build and 504 in the 8x8 build. Egress `large_head_class0_priority` and `large_head` check each 288-flit head against the progress bound only, because the specification gives class 3 0.0625 of the port at `C0_RATE` 192 with classes 0 to 2 backlogged, and the 2,475-cycle bound the test used before came from the oldest-first admission of review row DR-2. Their worst waits are 3,851 and 1,934 cycles.
- Most formal tasks keep two-flit buffers, and CI runs `packets` at depth 10 and `order` at depth 11, one step below their earlier depths. With four-flit buffers the same-address fault of review row R3-4, planted in a copy (`dv/formal/side_fault.sh`), still passes at depth 11 and needs depth 12, which does not fit the 2,400 s limit per task. Only the router tests `side_ram_same_address` and `escape_stream_deep` and the input unit checker catch it. Every proof is bounded and none converged under induction.
- The mutant table holds three equivalent rows against the two waivers allowed: M20 (proved with eqy), M21 (proved with SymbiYosys on the admission unit at 2x2, 4x4 and 8x8 sizes) and M40 (proved with SymbiYosys on the input unit at one class and four-flit buffers). A row leaves the table only when it does not build or its line is gone, so the third waiver stays. `make mutants` prints the excess and does not fail on it.
- Mutants M19 and M32 change the reset value of the tile's configuration register, which holds only while the tile is in reset and shows at no port, so `top/reset_config` reads that register through a probe bound into each tile.
- The flat Verilator lint of the whole 8x8 fabric (`make lint8`, over half an hour and about 9 GB) and its Yosys elaboration (`make elab8`) stay outside CI. `make lint` covers the 8x8 build as the tile at 8x8 sizes plus the fabric over the tile's wrapper.
- `phk_fabric` has no line or branch counted as hit, and `phk_egress` has its protocol-error report uncovered. Both are inside the overall figures.
- A router counts a flit with one error on its link and another in its input buffer twice, and its ECC counters are exact unless more than 63 events of one counter wait in its backlog. The egress ECC counter increments saturate at 7 per cycle.
- A second double-bit payload error in a flit that is already poisoned is not counted, because routers pass a poisoned payload on with its check bits unchanged and cannot tell a new error from the first.
- A sink that stops draining still stalls traffic between other ports: packets to it that wait in escape VCs hold them until the stall limit puts its port in discard, so traffic between other ports that needs those VCs (ordered packets, and packets that fall back to them) can be delayed for up to about the stall limit. Mending it needs space at the destination for every packet in the mesh (an end-to-end reservation of store space for in-order packets as well), which is not built. A source whose own local escape VC of a class is stalled for 64 cycles sends the next packet of a flow with nothing outstanding open, round the stall (`top/escape_stall_open`), but its packets already in that VC, and flows with packets outstanding, still wait. `top/stopped_sink_row` shows this in one mesh row, where no frame from the second port reaches the third for 3,542 cycles after the sink of the fourth stops, and it is listed in `dv/known_failures.txt`. With `STALL_LIMIT` 0 a stopped sink never enters discard, so such a delay has no end. `top/stopped_sink_unlimited_seed1` (seed 482, known failing) stops the sink of port 0 while ports 1, 4 and 5 send to it, and a 1-flit class 1 frame from port 6 to port 8, sent ordered because its flow had sent a frame 196 cycles before, is still held 6,318 cycles after it was handed to its driver, against a limit of 317. Only 1 of 118 seeds tried fails, and seeds 401 to 403 pass with every frame within 43 cycles.
- The Murphi models leave out several classes and destinations, credits and disabled ports. The message model leaves out error tails on in-order packets, and the pipeline model leaves out discard and the bypass.
- In the long random runs, port enables change only while the fabric is idle, and the error log check accepts any record of an erroring frame near the first one instead of predicting it exactly. With long sink stalls the progress bound reaches millions of cycles and no longer constrains.
- The 48-pair layout of the 8x8 malformed-load measurement in `make test8` has not been run. The figure in the results table was summed over 27 pairs with the same method on the RTL before this round.
- `top/drain_deep` checks `DRAINED` against at most 65 packets appended and not yet taken at the port, and fails: the bit reads 1 with 69 frames untaken, because the reader frees a descriptor or slot and sends its release when it reads the last flit from the store, and up to 5 such frames wait in the output stage. The interface specification was corrected to that rule (70 packets of a flow not yet taken, design review row E-1), and `top/drain_deep_output_stage` checks it and passes. The failing test stays listed.
- In the source cases of `state_drain_sent`, `state_drain_acked` and `state_drain_expected`, `DRAINED` already reads 1 at the first poll, so of those four tests only `state_drain_held` sees the bit at 0. The `state_lost_*` tests of tables 0, 1 and 4 still reset their flow with `FLOW_RESET` alone, without `FLOW_FENCE` or a `DRAINED` poll, which the specification leaves unspecified, although they pass.
