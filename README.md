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

The machine needs Verilator 5, slang, Yosys with `read_slang`, Python 3 and make. The test command, which CI runs, is:

```
make lint elab test
```

CI (`.ci/run`) also runs the mutants of the units whose rows have been run so far (`make mutants MUTANT_BENCHES="admit csr ingress"`).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` on the 4x4 fabric and slang on both builds (waivers in `rtl/lint.vlt`) |
| `make elab` | Yosys through `read_slang`: no latch, initial value, combinational loop, undriven or multiply driven net (4x4 flat, 8x8 module by module) |
| `make test` | every testbench under `dv/` except the 8x8 top level, fixed seeds, ending with `N passed, N failed` |
| `make lint8` | Verilator `-Wall` on the 8x8 fabric (over half an hour, outside CI) |
| `make test8` | the 8x8 top-level bench: smoke, zero-load latency and the saturation measurement (outside CI) |
| `make model` | the Murphi models through rumur (installs it with apt if missing) |
| `make formal` | SymbiYosys bounded proofs on a one-class, two-VC, two-deep router |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the design |
| `make synth BLOCK=router` | ASAP7 synthesis and slow-corner timing of one block (`router`, `egress` or the tile, `node`) through OpenROAD-flow-scripts in `$FLOW_HOME` |
| `make pnr BLOCK=router` | place and route of one block |

## Measured results

The figures below were measured by the make target named beside each. Targets are those of the specification.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Zero-load head latency, first beat in to first beat out, 4x4, 0 to 6 hops | at most 3H + 8 | 3H + 6 at every distance | `make test` (`top/latency`) |
| Router latency per hop | 3 cycles | 3 cycles for every head | `make test` (`router/latency`) |
| Egress bypass, first flit on the link to TVALID | 1 cycle | 1 cycle | `make test` (`egress/latency`) |
| One-flit packets through the egress | 1 flit per cycle in and out | 4,000 flits in 4,000 to 4,002 cycles, also in discard | `make test` (`egress/line_rate*`) |
| Single-flow stream, 2-flit and 20-flit frames, 4x4 | 0.90 flit per cycle (test threshold) | 0.974 and 0.998 | `make test` (`top/stream`) |
| Single-flow stream, 2-flit and 20-flit frames, 4x4 | 0.90 flit per cycle (test threshold) | 0.971 and 0.869 | `make test` (`top/stream`, known failing) |
| Class shares at a port fed by every other source, 4x4 | each class c > 0 at least (1 - C0_RATE/256) w_c / W of the flits | reset values: 0.246, 0.241 and 0.257 against 0.1875; `C0_RATE` 96, weights 2, 8, 4, 2: class 1 0.258 against 0.3125 | `make test` (`top/hotspot_class0`, known failing) |
| Saturation throughput, 8x8, uniform, 1 to 39 flits | at least 0.40 flit per cycle per node | not measured yet | `make test8` (`top8/saturation8`) |
| Fairness at offered load 1.0, 8x8 | every source within 15% of the mean | not measured yet | `make test8` |
| Single-flow stream, 2-flit and 20-flit frames, 4x4 | 0.90 flit per cycle (test threshold) | 0.971 and 0.869 | `make test` (`top/stream`, known failing) |
| Saturation throughput, 8x8, uniform, 1 to 39 flits | at least 0.40 flit per cycle per node | not measured yet | `make test8` (`top8/throughput8`) |
| Fairness at offered load 1.0, 8x8 | every source within 15% of the mean | not measured yet | `make test8` (`top8/fairness8`) |
| 1% malformed frames, 4x4 | no good packet lost or reordered | passes (`malformed_random`, two seeds) | `make test` |
| Router synthesis, ASAP7 slow corner, 2,500 ps | no negative slack | +135 ps before placement, 98,080 cells, 6,824 flops, 40 macros | `make synth BLOCK=router` |
| Constrained-random runs, 4x4, 3,400 frames per seed over four phases | every packet delivered once and in order within the progress bound, counters and error log as the model | 4 of 4 seeds pass (two with 1% malformed frames), 34,251 to 38,997 cycles and 3,044 to 3,253 frames delivered per seed | `make test` (`top/random_long_*`) |
| Packets retired in one discard, 4x4, ten flows to a dead sink | consecutive within each flow | passes, 94 of 192 packets retired, one run per flow | `make test` (`top/dead_flows`) |
| Router synthesis, ASAP7 slow corner, 2,500 ps | no negative slack | +61 ps before placement, 177,843 cells, 19,389 flops, 35 macros | `make synth BLOCK=router` |
| Egress synthesis, ASAP7 slow corner | no negative slack | +199 ps before placement | `make synth BLOCK=egress` |
| Router synthesis, ASAP7 slow corner, 2,500 ps | no negative slack | +61 ps before placement, 177,843 cells, 19,389 flops, 35 macros | `make synth BLOCK=router` |
| Egress synthesis, ASAP7 slow corner, 8x8 sizes | at most 80,000 cells and 10,000 flops, 250 ps of setup slack in every path group | 67,524 cells (53 macros), 8,222 flops, +339 ps before placement | `make synth BLOCK=egress` |
| Router bounded proofs (one class, two VCs, two-deep buffers) | no loss, duplication or interleaving within a VC | 6 of 6 tasks pass at depths 10 to 13 | `make formal` |
| Ordering protocol models | no error or deadlock | message model 1,240,200 states, pipeline model 144,884 states, both clean | `make model` |

Synthesis detail per pipeline stage is in `syn/results.rst`. Place and route of a block has not reached routing yet.

## Known issues

Each line is a failing test, an unmet target, a check not yet run or a weakness found during the work.

- A head may now follow a tail into the adaptive VC of the local link with one credit. This change to the local link rule has not been through a design review, and its effect on the saturation and fairness figures is unmeasured because the 8x8 bench has not been run.
- The 8x8 top-level bench (`make test8`: smoke, latency, saturation and fairness) has not been built or run, so the saturation (0.40) and fairness (15%) targets are unmeasured.
- `top/stream` fails: a single 20-flit flow reaches 0.869 flit per cycle against the 0.90 the test checks, so ordered streams do not yet run at the full port rate the design aims for.
- The 8x8 top-level bench (`make test8`) does not finish building. Verilator 5.052 builds the tile as a hierarchical block but its top-level model still holds the whole tile and never calls the library, so the top-level verilation grows past 9 GB and did not complete in 47 minutes. None of its tests (smoke, fault path, latency, throughput, fairness, far-source hot spot, malformed load) has run, so the saturation (0.40), fairness (15%), 8x8 latency and malformed-load targets are unmeasured.
- Verilator `-Wall` on the whole 8x8 fabric takes over 30 minutes and about 9 GB, so it is not part of `make lint`. Its last complete run, before the tile got flat ports, reported three width and unused-parameter warnings, which were fixed but not re-run to completion (`make lint8`).
- Yosys elaboration of the 8x8 fabric did not finish within 25 minutes, so `make elab` checks the 4x4 fabric flat and the 8x8 check (`make elab8`) runs outside CI.
- Of the 30 deliberate test bugs in `dv/mutants/mutants.tsv`, the 14 of the admission unit, register block and ingress have been run: 12 are caught, M21 is waived as equivalent and M25 is still waived in `dv/mutants/waived.tsv` for want of a test with an illegal acknowledgement. The admission bench now has that test (`admit/illegal_acks`), which fails on a copy with M25 applied, run by hand, but the waiver has not been withdrawn. The 16 rows of the router, egress and top level have not been run.
- No coverage target exists yet.
- The router is 98,080 cells at synthesis (6,824 flops, 40 macros), above its target of 90,000 cells. Per-tile place and route has not been tried at this size.
- The worst router paths (the route of an arriving head, through its check and the first allocation iteration, into the class pointers and output credit counters) have 135 to 138 ps of slack before placement, short of the 250 ps target, and will probably fail after it.
- The egress has -25 ps of hold from the link VC input to the landing RAM address before placement.
- The router is 177,843 cells and 19,389 flops at synthesis, about 2.5 times the plan's budget for a whole tile, mostly the per-slot side fields held in flops. Per-tile place and route is not feasible on this machine until that is reduced.
- The worst router paths (age level through the first allocation iteration into the class pointers and credit counters) have 61 to 78 ps of slack before placement and will probably fail after it.
- The egress has -25 ps of hold from the link VC input to the landing payload RAM address before placement.
- No place and route has reached routing, and no gate-level simulation has been run.
- The formal proofs are bounded at depths 10 to 13. Unbounded proof did not converge, and the loss of the last flit on a VC is checked only in simulation.
- A unit reports one error event per cycle, so a second error kind found by the same unit in the same cycle is counted but can miss its status bit.
- While a port stops draining, traffic between other ports that shares its escape VCs can be delayed for up to about the stall limit before discard starts.
- The Murphi models leave out several classes and destinations, credits and disabled ports. The message model leaves out error tails on in-order packets, and the pipeline model leaves out discard and the bypass.
- The top-level bench does not yet compare good-packet throughput with and without malformed frames, and lacks the far-source hot-spot case of the review table.
- The router corrects a single error in the copy of a field it does not use without counting it, and header errors that arise inside its buffer are corrected at the output without being counted.
- Double-bit errors inside the egress store and the landing payload RAM are decoded but are not injected by any test.
- `top/double_bit_head` fails: a double-bit error in header copy a of a head held in the local input buffer of its source router is repaired and the packet is delivered whole, but no `HDR_COPY` event is logged (`ERR_LOG0` reads 0). The test stops there, so `HDR_REPAIRS` was not read and its header copy b, control copy and payload cases have not run.
- `top/hotspot_class0` fails: with every other source sending all four classes to one port, the reset configuration meets the class shares, but with `C0_RATE` 96 and weights 2, 8, 4 and 2 class 1 receives 0.258 of the port's flits against its 0.3125. Every class gets about its offered quarter, and the test does not show that every class was waiting at the port, so the fault can lie in the offered load rather than in the arbiter.
- Double-bit errors inside the egress store are decoded but are not injected by any test.
- The top-level bench does not yet compare good-packet throughput with and without malformed frames, and lacks the trickling sink, two-acknowledger and far-source hot-spot cases of the review table.
- The router corrects a single error in the copy of a field it does not use without counting it, and header errors that arise inside its buffer are corrected at the output without being counted.
- `top/ecc_egress` (bit errors injected into the egress store and landing buffers) has not run to completion. In its one run the single-bit store case passed and the double-bit store packet was delivered error-marked, and then the test stopped on a bench fault (expected counts passed by value). The fixed test has not been rebuilt or run, so the landing-buffer cases and the double-bit counts are unchecked.
- The 4x4 top-level bench takes about 6.5 minutes to build on 8 cores.
- The 4x4 top-level suite has not been run since the egress moved its landing payloads, descriptor fields and expected numbers into RAMs. Its build did not finish within the time available on a loaded machine, so only the egress bench (37 tests) covers that change.
- Tile synthesis (`make synth BLOCK=node`) is configured but has not been run to completion, so there are no mapped tile figures or tile paths. A generic yosys count of the tile with the current router gives about 350,000 gates and 37,000 flops, well above the tile budget of 200,000 cells (`syn/results.rst`).
- The cycle-level ordering model reads the egress expected number in the decision cycle, while the RTL reads it a cycle ahead from RAM with forwarding. The read ahead is covered by the egress tests only.
