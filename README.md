# Chimbote-DAQ

Chimbote-DAQ is a 32-link time-of-flight PET coincidence front end in SystemVerilog. It merges the
singles of every detector module into one time-ordered stream behind heartbeat watermarks, forms prompt
and delayed coincidences, and counts every single that enters under exactly one outcome in exactly one
frame, chosen by its own timestamp. Frame records carry per-module statistics, raw and decay-corrected,
and the busy ticks of every stage. Pairs and frame records go to two host rings through an AXI4 master.

```
 link 0..N-1        +---------+   +-------+   +--------+   +-----+   AXI4 128-bit
 AXI4-Stream ------>| ingress |-->| merge |-->| sorter |-->| DMA |--> host rings
 64-bit             +---------+   +-------+   +--------+   +-----+
                         | lane       | late,      | outcomes,  ^ frame records
                         v events     v markers    v stats      |
                   +------------+  frame view  +-------------+  |
                   | accountant |<------------>| frame stats |--+
                   +------------+              +-------------+
                                                  |      ^
                 AXI4-Lite -----> control         v      |
                                               +-----------+
                                               |   decay   |
                                               +-----------+
```

## Contents

| Folder | What is there |
|---|---|
| `rtl/` | The RTL, one module per file, with `cbd_common.f`, `cbd_large.f` (32 links, 32-entry window, 128-entry delay line) and `cbd_small.f` (8, 16, 64) |
| `dv/` | Unit testbenches, the top-level testbench with behavioural detectors, the NumPy reference model, scenarios in `dv/tests/cases/`, coverage, mutants, the gate-level testbench |
| `doc/` | `interface.rst` (ports, registers, records, rules), `architecture.rst`, `decay.rst`, `verification.rst`, `formal.rst`, `model.rst`, `design_review.rst`, `synthesis.rst` |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the watermark protocol and the merge pipeline |
| `syn/` | Elaboration checks, the config and SDC for the stock OpenROAD flow, and the synthesis and layout scripts |
| `sw/cbd_regs.h` | Register header for software |

## Features

- Link ingress per module: word parsing, 56-bit time extension (nearest local time until the first epoch
  word), order and malformed checks, a 64-word FIFO in a RAM wrapper with heartbeat and single holding
  registers, silence that only accepted words end, lagging links that stop holding the watermark after
  `SILENT_TIMEOUT`, words far ahead of local time refused as order errors, lane events with their frame
  slots, and a stop cut that files late words and earlier ahead-stamped drops in the last frame.
- Watermark merge: leaves with late tokens and clamps at half the key window, a tree of 2-way nodes on 37-bit keys at one item
  per cycle, a root that checks lateness on the full key, tags frames and inserts the apply and close
  markers behind their own watermarks, and an end of stream at a stop that drains the merge before the
  last close.
- Coincidence sorter: qualification, a prompt sliding window and a delayed sliding window fed by a delay
  line, the discard, all-pairs and highest-energy policies, the module-pair acceptance table, exact
  outcome flags, and a 64-entry record queue with a partner store that keeps or loses an arrival's pairs
  whole, frees window entries at close and never stalls the stream for the host.
- Accountant: time base, frame sequencer with descriptors and rebinding, the two-step close, a frame view
  cut at the stop time, busy ticks filed by the local time of their own cycle, and lane-fed, stream-fed
  and global counters in swept two-bank RAMs.
- Frame statistics and record builder, and a decay corrector with two generated constant tables and one
  word-serial multiplier.
- Output DMA with allocation and write pointers, 16-beat bursts that never cross 4 KB or the ring end, up
  to four outstanding, and error stop and recovery with exact loss counts.
- Control: the full AXI4-Lite register map, shadow settings applied at a timestamp, start, stop,
  interrupts and status counters.

## Checks

The test command is `make lint elab formal coverage mutants test`. `.ci/run` runs the same targets: lint,
elab and formal in the background beside coverage, then mutants, then the tests, whose runner it calls
directly so that its summary of every check ends the output. The mutants take their runs of the unchanged
tree from the coverage run. The other targets run outside CI.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` | yes |
| `make test` | Every test in `dv/tests.txt`: unit testbenches, the top-level scenarios against the reference model, the register header check. Each model is built once | yes |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net | yes |
| `make coverage` | Every test again with Verilator line and branch coverage, per build, at least 90% each, and the cover points of the test plan | yes |
| `make formal` | SymbiYosys proofs from the repository root, every task, depths in `doc/formal.rst` | yes |
| `make mutants` | The live rows of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test | yes |
| `make full-frames` | 1 ms frames at 8 Mcps on all 32 links of the large build, against the model | no |
| `make model` | Murphi models (Debian package rumur) | no |
| `make synth` | Synthesis and slow-corner timing on ASAP7 at 450 MHz | no |
| `make pnr` | Layout of each unit through the stock flow, one at a time, each checked by `syn/check_pnr.py` (every net routed, no router DRC, no negative setup or hold slack at WC and BC) | no |
| `make pnr-check` | Reads the reports of finished layouts again | no |
| `make gate` | On the synthesized small build: `regs_strobe` in Icarus from X, then the singles scenario `dv/gate/gate_singles.scn` in Verilator on the netlist flattened into the gates of the platform's Liberty functions | no |

The large build has about 1.19 million cells after synthesis and the small one about 526,000, so layout
is done unit by unit: ingress, decay, ctrl and dma at the large build, and merge, acct, frame_stats and
sorter at a reduced size (4 links, 4-entry window, 16-entry delay line), all from `syn/config.mk` and
`syn/constraint.sdc`.

## Measured results

Figures are in cycles from simulation unless a unit is given. Each names the target that measured it.

| Figure | Target | Result |
|---|---|---|
| Decision latency of every single, 8 links at 8 Mcps, bound `LATENESS` + `DELAY` + 64 = 1201 | `make test` (`poisson_basic_*`) | 735 to 770 cycles |
| Decision latency of every single, 32 links, reference scan | `make test` (`throughput_ref_*`) | 771 to 839 cycles (858 under `all` with every pair accepted) |
| Decision latency, 1 ms frames at 8 Mcps on all 32 links of the large build, 4 frames | `make full-frames` | 880 cycles, 778,369 singles counted |
| Reference scan, 32 links, every policy, memory ready and stalling 10% | `make test` (`throughput_ref_*`) | no single or record lost |
| Reference load under `all` with every pair accepted | `make test` (`throughput_ref_all_table`) | no single or record lost |
| Busy ticks (silent, DMA stall, ASIC dead) per frame against the model | `make test` | exact in every scenario |
| FIFO-full and sorter stall ticks per frame against the testbench's own per-cycle count | `make test` | equal in every frame of every top-level scenario, to the tick in `overflow` (3,720), `dma_backpressure_50`, `stress_all_4ns`, `throughput_ref_all` |
| DMA list-mode throughput into a memory that accepts every beat | `make test` (`dma`) | 1.00 records per cycle |
| Decay factor relative error against float64, 0 to 32 half-lives | `make test` (`decay`) | below 2^-23.17 |
| Sorter throughput with every item a qualified single | `make test` (`sorter`) | about 0.75 items per cycle |
| Line and branch coverage, large build | `make coverage` | COVERAGE_LARGE |
| Line and branch coverage, small build | `make coverage` | COVERAGE_SMALL |
| Conservation, 4 links, 4-entry window (chain, sorter, merge, ingress) | `make formal` | bounded, depths 15, 14, 17, 16 |
| Merge in key order, nothing lost or doubled, released within 18 cycles once W passes, 4 links | `make formal` | bounded, depth 20, 16-bit time base, far-ahead limit 2^6 units |
| No pair both prompt and delayed, 4 links, 4-entry window | `make formal` | bounded, depth 18 |
| Mutants | `make mutants` | MUTANTS_RESULT |
| Conservation in simulation, every outcome within 128 cycles of W passing | `make test` (`formal_sim*`) | longest wait 52 cycles (`formal_sim_seed35`) |
| Random sweep of the small-build scenarios and the conservation simulation, outside CI | `CBD_SEED`/`CBD_KNOBS` sweep in `doc/verification.rst` | 708 runs, 3 distinct failures, all now tests |
| Murphi models, 15 configurations | `make model` | pass in 16 minutes on one thread, up to 7,171,213 states |
| Worst setup slack after synthesis, slow corner, 450 MHz, every unit of the large build alone | `make synth` | +126 ps (frame_stats) to +1,087 ps, sorter +341 ps on the current RTL |
| Whole large build after synthesis, unit tops kept apart, slow corner, 450 MHz | `make synth` (`top_large`) | 1,189,399 cells, 72 macros, 165,318 um^2, worst slack +391.7 ps |
| Whole small build after synthesis, unit tops kept apart, slow corner, 450 MHz | `make synth` (`top_small`) | 525,857 cells, 12 macros, 73,382 um^2, worst slack +447.0 ps |
| Ingress layout (large build), after extraction, 9,027 cells | `make pnr` | passes: routed, no DRC violation, setup +709.5 ps (WC) and +802.5 ps (BC), hold +59.2 ps (WC) and +10.6 ps (BC), on the ingress before the held drops |
| Decay, ctrl and dma layouts (large build) | `make pnr` | fail, see known issues |
| Gate-level `regs_strobe` on the small build netlist, from X | `make gate` (`--only reset`) | passes, 3,012 cycles, every control output known from the first edge out of reset |

## Known issues

Each line is a missed target, a failing check, a weakness or a feature not yet built.

KNOWN_ISSUES
