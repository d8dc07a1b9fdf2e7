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

The test command is `make lint elab formal coverage mutants test`. `.ci/run` runs these targets in this
order and calls the runner of `make test` directly, so that its summary of every check ends the output.
The other targets run outside CI.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` | yes |
| `make test` | Every test in `dv/tests.txt`: unit testbenches, the top-level scenarios against the reference model, the register header check | yes |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net | yes |
| `make coverage` | Every test again with Verilator line and branch coverage, per build, at least 90% each, and the cover points of the test plan | yes |
| `make formal` | SymbiYosys proofs from the repository root, every task, depths in `doc/formal.rst` | yes |
| `make mutants` | The live rows of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test | yes |
| `make full-frames` | 1 ms frames at 8 Mcps on all 32 links of the large build, against the model | no |
| `make model` | Murphi models (Debian package rumur) | no |
| `make synth` | Synthesis and slow-corner timing on ASAP7 at 450 MHz | no |
| `make pnr` | Layout of each unit through the stock flow, one at a time, each checked by `syn/check_pnr.py` (every net routed, no router DRC, no negative setup or hold slack at WC and BC) | no |
| `make pnr-check` | Reads the reports of finished layouts again | no |
| `make gate` | On the synthesized small build: `regs_strobe` in Icarus from X, then the singles scenario `dv/gate/gate_singles.scn` in Verilator (its build has not finished here) | no |

The large build has about 1.08 million cells after synthesis and the small one about 500,000, so layout
is done unit by unit: ingress, decay, ctrl and dma at the large build, and merge, acct, frame_stats and sorter at
a reduced size (4 links, 4-entry window, 16-entry delay line), all from `syn/config.mk` and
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
| Line and branch coverage, large build | `make coverage` | 97.5% of lines, 97.4% of branches, all 18 cover points hit |
| Line and branch coverage, small build | `make coverage` | 98.5% of lines, 98.4% of branches, all 18 cover points hit |
| Conservation, 4 links, 4-entry window (chain, sorter, merge, ingress) | `make formal` | bounded, depths 15, 14, 17, 16 |
| Merge in key order, nothing lost or doubled, released within 18 cycles once W passes, 4 links | `make formal` | bounded, depth 20, 16-bit time base, far-ahead limit 2^6 units |
| No pair both prompt and delayed, 4 links, 4-entry window | `make formal` | bounded, depth 18 |
| Mutants | `make mutants` | 25 killed, 2 proved equivalent, 2 waived, 1 known survivor (M018), 1 retired (M024) |
| Conservation in simulation, every outcome within 128 cycles of W passing | `make test` (`formal_sim*`) | longest wait 52 cycles (`formal_sim_seed35`) |
| Murphi models, 15 configurations | `make model` | pass in 16 minutes on one thread, up to 7,171,213 states |
| Worst setup slack after synthesis, slow corner, 450 MHz, every unit of the large build alone | `make synth` | +126 ps (frame_stats) to +1,087 ps |
| Whole large build after synthesis, unit tops kept apart, slow corner, 450 MHz | `make synth` (`top_large`) | 1,076,458 cells, 72 macros, worst slack +220.7 ps, on the RTL before the partner store |
| Whole small build after synthesis with 58 kept modules, slow corner, 450 MHz | `make synth` (`top_small`) | 516,570 cells, worst slack -8.2 ps, on the RTL before the partner store (flat on earlier RTL: 380,022 cells, +317 ps) |
| Ingress layout (large build), after extraction, 9,027 cells | `make pnr` | passes: routed, no DRC violation, setup +709.5 ps (WC) and +802.5 ps (BC), hold +59.2 ps (WC) and +10.6 ps (BC) |
| Gate-level `regs_strobe` on the small build netlist, from X | `make gate` (`--only reset`) | passes, 3,012 cycles, every control output known from the first edge out of reset |

## Known issues

Each line is a missed target, a failing check, a weakness or a feature not yet built.

1. At a stop, a drop filed before the stop in the last frame itself keeps its own outcome (`overflow` or
   `order`) even when it is stamped at or after the stop time, where the specification says `range`. Drops
   and dead ticks filed in the frame after the last frame are filed again in the last frame
   (`stop_far_words`). A link refiles one drop per cycle, so many ahead-stamped drops lengthen the stop.
2. The reset values of `LATENESS` (1024) and `SILENT_TIMEOUT` (4096) let a lagging link freeze W long
   enough for healthy links at 8 Mcps to overflow. The specification states the FIFO budget, and the
   scenarios use `SILENT_TIMEOUT` 1024. Heartbeats also take FIFO entries.
3. The sorter sustains about 0.75 items per cycle when every item is a qualified single with uniform gaps
   (about 0.67 with Poisson gaps), because the window stage moves one delayed window per cycle. The
   reference scan (0.57 per cycle) is met, but the sorter refuses the merge often. A second window move
   per cycle would give about 0.86 in a quick simulation, but it sits on the sorter's slowest path.
4. The release bound holds only with no link silent, every link that is not lagging within `LATENESS`,
   and the sorter ready. Outside the `latency` scenarios the testbench therefore asserts it on few singles
   (none in `overflow`, under 0.1% in `stress_all_*`). In `poisson_basic_*` and `throughput_ref_*` it
   asserts 99.8% to 100%, stalled singles included. Ingress drops and late singles are counted but not
   timed. `stress_all_16ns` reaches 2,013 cycles with the sorter stalled.
5. Under `all`, a window close is still held while an arrival naming its entry is being admitted, or while
   the previous single of the same entry still has pairs in the partner store. How often this delays
   outcomes at the top level is not measured. The conservation simulation waits 128 cycles after W passes
   and saw at most 52 (67 with a full queue in the sorter unit harness).
6. The record queue (64 entries in four banks of 16) and the partner store are flops, so
   `cbd_sorter_records` at the large size has about 19,100 flops against 6,700 before the partner store.
7. The decay factor assumes the frame start within 2^48 ticks (7.2 days) of `T_REF`, so 0 to 32
   half-lives holds only for half-lives up to 5.4 h.
8. Every proof is bounded (depths in the formal proofs document) and none reaches a drained state. The
   merge proofs run on a 16-bit time base (`CBD_NARROW_TIME` in `rtl/cbd_pkg.sv`), so at 56 bits the
   merge is only simulated.
9. Mutants: M018 (the apply marker one decision late) survives. No rule of the specification bounds it,
   and `dv/mutants/prove.py` shows it is not equivalent at the merge root, so it is listed as known in
   `dv/mutants/waivers.tsv` and does not fail `make mutants`. M031 (era step sign in `cbd_sorter_qual`)
   is killed by the `sorter_qual` unit test on the stage's stream clock, but was not shown to change a
   result at the block's ports. M019 and M030 are proved equivalent with Yosys (`equiv_simple`,
   `equiv_induct`), not eqy, which did not finish on these modules. M005 and M027 are waived.
10. The Murphi pipeline model has a one-stage leaf and root instead of the RTL's leaf queue and compare
    stages and the root's queues and output FIFO, so its release bound (6) and hold bound (7) hold for that
    pipeline only. The lagging counterexample comes from the watermark model.
11. Two rules that the models had to decide are not in the specification: a far single waiting at a stop
    always lies after the stop time (true at full scale, not on the 16-bit base of the proofs), and the
    silent bound of a lagging link is offered when its leaf is empty even if its FIFO still holds words.
    No path was found in the RTL where the second one loses a single.
12. The fakeram and fakeregfile macros have one library (0.7 V, 25 C), so macro timing is not checked at
    either corner's own conditions.
13. The gate-level run drives register accesses only (Icarus, about 3 cycles per second). The singles
    scenario `gate_singles` passes on the RTL, but a Verilator build of the small-build netlist did not
    finish its front end in 25 minutes, so no traffic has run at gate level.
14. `make mutants`, `make coverage` and `make formal` bring `.ci/run` to about 50 minutes on an 8-core
    machine under load, above the half-hour aim. The proof of M019 alone takes about 9 minutes.
15. Layout: only the ingress passes `make pnr` (routed, no DRC violation, no negative setup or hold slack
    at WC and BC). Decay failed three times in detailed routing: stopped after 90 minutes with 8,378
    violations, killed for memory, and stopped again to free memory. Its best figures are from global
    routing (no overflow, setup +566.8 ps, hold +32.7 ps over both corners). Ctrl and the reduced
    frame_stats were lost in detailed routing with the runs beside them. Dma and the reduced merge, acct
    and sorter have not been laid out, and `make pnr` has not run as a whole.
16. Synthesis on this revision's RTL covers the ingress alone (+817 ps). The whole large build (+220.7 ps)
    and the whole small build (-8.2 ps, with 58 kept modules, since reduced to the unit tops) were run on
    the RTL before the partner store, the shared stop bank and the 2^30 limit. The small build's failing
    path has since been shortened in the sorter but not synthesized again, and the sorter with its
    larger record module has not been synthesized at all.
