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
- A VC allocator that offers every free candidate output VC, and a separable request-grant-accept switch allocator with two iterations per slot, class 0 priority under a token bucket, weighted round robin for the other classes, and oldest-first selection by an age level that each sender puts on the link from a 9-bit birth epoch stamped at the ingress.
- Input buffers that keep the side fields of only the three oldest unsent flits of each VC in registers, read ahead from a protected side RAM, so one VC can send a one-flit packet every cycle.
- In-order delivery per flow through three admission modes (open, ordered on the escape network, reserved) and an egress reorder store of 32 KiB per port with end-to-end reservations, which writes and reads one flit every cycle.
- Ingress checks of destination, class, length, TKEEP, TLAST and idle gaps, with error tails for packets already in the mesh; egress stall timeout and port disable with discard at line rate.
- APB registers with per-port counters, first-error capture, sticky status and a maskable interrupt. The register map for software is `include/phk_regs.h`.

The ports, formats, ordering rules, error outcomes and registers are specified in `doc/interface.rst`. The microarchitecture is in `doc/design.rst`, the test plan in `doc/verification.rst`, the review findings in `doc/design_review.rst` and the ordering protocol models in `doc/ordering_model.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one module per file, with file lists per folder, `rtl/phk.f` for all of it and `rtl/fabric_4x4.f`, `rtl/fabric_8x8.f` for the two builds |
| `dv/` | unit and top-level testbenches, the test runner, formal proofs (`dv/formal`) and the mutation scripts (`dv/mutants`); `dv/tests/cases/` holds inputs the project writes |
| `doc/` | specification and design documents (reStructuredText) |
| `include/` | register header |
| `model/` | Murphi models of the ordering protocol |
| `syn/` | ASAP7 synthesis and place-and-route configuration, the elaboration check and `syn/results.rst` |

## Building and testing

The machine needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and make. The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants MUTANT_BENCHES="admit csr egress ingress prim router"
```

`.ci/run` starts the proofs on three cores beside the other steps, writes each step's log to `build/ci/`, and ends with the sum of every step's `N passed, N failed`. Tests listed in `dv/known_failures.txt` and cover points listed in `dv/cover/known_misses.txt` are reported by name and not run or counted.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` on the 4x4 fabric and on the tile at 8x8 sizes, and slang on both builds (waivers in `rtl/lint.vlt`) |
| `make elab` | Yosys through `read_slang` on the 4x4 fabric: no latch, initial value, combinational loop, undriven or multiply driven net |
| `make test` | every testbench under `dv/` except the 8x8 top level, fixed seeds, built with coverage, ending with `N passed, N failed` |
| `make coverage` | line and branch coverage of `rtl/` merged over the last `make test`, per unit and overall, and the cover points of `dv/cover/` by name |
| `make formal` | SymbiYosys bounded proofs on a one-class, two-VC, two-deep router, each task with its depth |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the design against its catching test |
| `make lint8`, `make elab8` | Verilator and Yosys on the whole 8x8 fabric (outside CI) |
| `make test8` | the 8x8 top-level bench: latency, throughput, fairness, far-source hot spot, malformed load and the corner cases (outside CI) |
| `make model` | the Murphi models through rumur (installs it with apt if missing) |
| `make synth BLOCK=router` | ASAP7 synthesis and slow-corner timing of one block (`router`, `egress` or the tile, `node`) through OpenROAD-flow-scripts in `$FLOW_HOME` |
| `make pnr BLOCK=router` | place and route of one block |

The 4x4 top-level bench takes about 14 minutes to build on 8 cores, half of it in Verilator. In the last full `.ci/run` (55 minutes), lint took 5 minutes, elab 6, test 39, coverage a few seconds and mutants 6, with the proofs beside them.

## Measured results

The figures below were measured by the make target named beside each. Targets are those of the specification.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Zero-load head latency, first beat in to first beat out, 4x4, 0 to 6 hops | at most 3H + 8 | 3H + 6 at every distance | `make test` (`top/latency`) |
| Router latency per hop | 3 cycles | 3 cycles for every head | `make test` (`router/latency`) |
| Egress bypass, first flit on the link to TVALID | 1 cycle | 1 cycle | `make test` (`egress/latency`) |
| One-flit packets through the egress | 1 flit per cycle in and out | 4,000 flits in 4,000 to 4,002 cycles, also in discard | `make test` (`egress/line_rate*`) |
| One-flit packets on one router VC | 1 flit per cycle | passes with 3 to 16 flits buffered | `make test` (`router/escape_stream_deep`) |
| Single-flow stream, 2-flit and 20-flit frames, 4x4 | 0.90 flit per cycle (test threshold) | 0.971 and 0.997 | `make test` (`top/stream`) |
| Class shares at a port fed by every other source, 4x4 | each class c > 0 at least (1 - C0_RATE/256) w_c / W of the flits | reset values: 0.246, 0.241 and 0.257 against 0.1875; `C0_RATE` 96, weights 2, 8, 4, 2: class 1 0.258 against 0.3125 | `make test` (`top/hotspot_class0`, known failing) |
| Constrained-random runs, 4x4, 3,400 frames per seed over four phases | every packet delivered once and in order within the progress bound, counters and error log as the model | 3 of 4 seeds pass (one with 1% malformed frames), 32,907 to 35,282 cycles and 3,083 to 3,232 frames delivered per seed; the fourth is listed below | `make test` (`top/random_long_*`) |
| Packets retired in one discard, 4x4, ten flows to a dead sink | consecutive within each flow | passes, 84 of 151 packets retired, one run per flow | `make test` (`top/dead_flows`) |
| 1% malformed frames, 4x4 | no good packet lost or reordered | passes (`malformed_random`, two seeds, 640 frames each) | `make test` |
| Saturation throughput, fairness, 0 to 14 hop latency, malformed load and far-source hot spot, 8x8 | 0.40 flit per cycle per node, 15%, 3H + 8 | not measured, the 8x8 bench does not build here (known issues) | `make test8` |
| Line and branch coverage of `rtl/` over `make test` | 90% each | 97.9% of lines and 96.7% of branches, all 57 cover points hit | `make coverage` |
| Router synthesis, 8x8 sizes, ASAP7 slow corner, before placement | at most 90,000 cells and 7,000 flops, 250 ps of setup slack in every path group | 98,080 cells (40 macros), 6,824 flops, +135 ps | `make synth BLOCK=router` |
| Egress synthesis, 8x8 sizes, ASAP7 slow corner, before placement | at most 80,000 cells and 10,000 flops, 250 ps in every path group | 67,524 cells (53 macros), 8,222 flops, +339 ps | `make synth BLOCK=egress` |
| Tile synthesis at node 27 of the 8x8 build, before placement | at most 200,000 cells, 250 ps in every unit | 236,456 cells (93 macros), 24,282 flops, +249 ps | `make synth BLOCK=node` |
| Router bounded proofs (one class, two VCs, two-deep buffers) | no loss, duplication or interleaving within a VC, and every flit drains | 7 tasks pass at depths 10 to 13, none converges under induction | `make formal` |
| Deliberate test bugs | 30 rows caught, at most two waivers | 25 of 30 killed by their named tests, M20 proved equivalent with eqy and M21 argued equivalent (the two waivers), M19, M26 and M28 not run yet | `make mutants` |
| Ordering protocol models | no error or deadlock | message model 1,240,200 states, pipeline model 144,884 states, both clean | `make model` |

Synthesis detail per unit and per pipeline stage is in `syn/results.rst`. Place and route of a block has not reached routing yet.

## Known issues

Each line is a failing test, an unmet target, a check not yet run or a weakness found during the work.

- The 8x8 top-level bench (`make test8`) does not build on this machine. Its flat verilation grew past 12 GB and had not finished after 40 minutes on the shared machine, and Verilator 5.052 builds the tile as a hierarchical block but its top-level model still holds the whole tile and never calls that library. None of its tests has run, so the saturation (0.40), fairness (15%), 8x8 zero-load latency and malformed-load targets, the far-source hot spot and the 8x8 runs of the corner cases are unmeasured.
- The router is 98,080 cells at synthesis, above its 90,000 (its flops, 6,824, meet their 7,000). Its worst paths (a route bit of an arriving head, through the check of header copy a and the first allocation iteration, into the class pointers and output credit counters) have 135 and 138 ps of slack before placement against the 250 ps target. The same path has +249 ps in the tile run. This is the second attempt at both figures.
- The tile is 236,456 cells against its 200,000. The router and the admission unit (54,659 cells, per-destination tables in flops) account for the excess.
- Hold is -25 ps before placement at the buffer macro address inputs of the router and at the landing payload RAM of the egress, left to placement.
- No place and route has reached routing, and no gate-level simulation has been run.
- `top/double_bit_head` fails: a double-bit error in header copy a of a head held in the local input buffer of its source router is repaired and the packet is delivered whole, but no `HDR_COPY` event is logged. Header errors that arise inside a router buffer are corrected at the output without being counted, and the router corrects a single error in the copy of a field it does not use without counting it. The test's header copy b, control copy and payload cases have not run.
- `top/hotspot_class0` fails: with every other source sending all four classes to one port, the reset configuration meets the class shares, but with `C0_RATE` 96 and weights 2, 8, 4 and 2 class 1 receives 0.258 of the port's flits against its 0.3125. Every class gets about its offered quarter, and the test does not show that every class was waiting at the port, so the fault can lie in the offered load rather than in the arbiter.
- A head may follow a tail into the adaptive VC of the local link with one credit. Its review found no fault in the design but two gaps in the unit checks: the formal environment and the router bench still send only atomic heads on the local adaptive VC (review rows R4-1 and R4-2).
- The formal bench keeps two-flit buffers. With four-flit buffers, which reach the side RAM path (review row R3-5), the proofs do not finish within their time limit, so that path is checked in simulation only. Every proof is bounded (depths 10 to 13) and none converged under induction.
- Mutants M19, M26 and M28 (in `phk_node` and `phk_fabric`) need a top-level build each and have not been run, so CI leaves them out.
- The Verilator `-Wall` lint of the 8x8 build covers the tile at 8x8 sizes. The whole 8x8 fabric is checked by slang in `make lint` and by Verilator only in `make lint8` (over half an hour, about 9 GB), and its Yosys elaboration (`make elab8`) did not finish within 25 minutes.
- `phk_fabric` has no line or branch counted as hit (0 of 6 lines), and `phk_egress` has its protocol-error and double-bit reports uncovered (10 of 12 lines). Both are inside the overall figures.
- `top/random_long_faults_seed2` fails and is listed: after the merge this seed admits only 2,862 of its 3,400 frames, below the 3,000 that the test requires of its own size, because more destinations were disabled at the ingress. No delivery or counter check failed.
- A unit reports one error event per cycle, so a second error kind found by the same unit in the same cycle is counted but can miss its status bit. The router's ECC increments saturate at 7 per cycle, while up to 10 events per cycle are possible.
- A double-bit error in the landing payload RAM is counted twice, at the landing buffer and again at the store. The egress descriptor and expected-number RAMs carry no ECC, as the flops before them had none.
- An open or ordered head that carries the wrong sequence number moves its flow's expected number past its own, and the protocol error is reported a cycle later. The specification does not define the expected number after such a head.
- The cycle-level ordering model reads the egress expected number in the decision cycle, while the RTL reads it a cycle ahead from RAM with forwarding. The read ahead is covered by the egress tests only.
- While a port stops draining, traffic between other ports that shares its escape VCs can be delayed for up to about the stall limit before discard starts.
- The Murphi models leave out several classes and destinations, credits and disabled ports. The message model leaves out error tails on in-order packets, and the pipeline model leaves out discard and the bypass.
- In the long random runs, port enables change only while the fabric is idle, and the error log check accepts any record of an erroring frame near the first one instead of predicting it exactly. With long sink stalls the progress bound reaches millions of cycles and no longer constrains.
- A release that arrives in the same cycle as, or one cycle after, a reserved head to the same destination is accepted is either not reported or frees the new reservation. The specification leaves this outcome open, and the illegal acknowledgement test avoids that window.
- `top/ecc_egress` fails and is listed: in the final run its store cases passed (a single-bit error corrected and counted, a double-bit error delivered error-marked), but its landing-buffer cases aimed the fault at the landing RAM that held payloads before the egress moved them to a payload RAM of their own, so the fault never fired. The target is now the payload RAM, and the test has not been run since.
