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
  slots, drops stamped ahead of local time held in a 4-entry store until local time passes them and
  counted within 36 cycles of it, and a stop cut that files late words and held or earlier
  ahead-stamped drops in the last frame.
- Watermark merge: leaves with late tokens and clamps at half the key window, a tree of 2-way nodes on
  37-bit keys at one item per cycle, a root that checks lateness on the full key, tags frames, inserts the
  apply and close markers behind their own watermarks and holds W 6 ticks behind local time until the
  last frame is set, arms taken or refused at the root against the W it holds, and an end of stream at a
  stop that drains the merge before the last close.
- Coincidence sorter: qualification, a prompt sliding window and a delayed sliding window fed by a delay
  line, both judged by the windows still open, the discard, all-pairs and highest-energy policies, the
  module-pair acceptance table, exact outcomes from an outcome store in arrival order, and a 64-entry
  record queue with a partner store that keeps or loses an arrival's pairs whole, frees window entries at
  close and never stalls the stream for the host.
- Accountant: time base, frame sequencer with descriptors and rebinding, a first frame view in the cycle
  after the start, the two-step close, a frame view cut at the stop time, busy ticks filed by the local
  time of their own cycle, and lane-fed, stream-fed and global counters in swept two-bank RAMs.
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
| Line and branch coverage, large build | `make coverage` | 97.5% of lines, 97.3% of branches, all 18 cover points hit |
| Line and branch coverage, small build | `make coverage` | 98.5% of lines, 98.6% of branches, all 18 cover points hit |
| Conservation, 4 links, 4-entry window (chain, sorter, merge, ingress) | `make formal` | bounded, depths 15, 14, 17, 16 |
| Ingress and merge never lose or duplicate a single, 4 links | `make formal` (`ingress_mark`, `mark`) | proved by induction, any trace length |
| Merge in key order, nothing lost or doubled, released within 18 cycles once W passes, 4 links | `make formal` | bounded, depth 20, 16-bit time base, far-ahead limit 2^6 units |
| No pair both prompt and delayed, 4 links, 4-entry window | `make formal` | bounded, depth 18 |
| Mutants | `make mutants` | 25 killed, 2 proved equivalent, 2 waived, 1 known survivor (M018), 1 retired (M024) |
| Conservation in simulation, every outcome within 128 cycles of W passing | `make test` (`formal_sim*`) | longest wait 61 cycles (`formal_sim`) |
| Random sweep of the small-build scenarios and the conservation simulation, outside CI | `CBD_SEED`/`CBD_KNOBS` sweep in `doc/verification.rst` | 708 runs, 3 distinct failures, all now tests |
| Random sweep of the large-build scenarios (`stress_all_*`, `throughput_ref_*`), outside CI | `CBD_SEED`/`CBD_KNOBS` sweep in `doc/verification.rst` | 597 runs, one failure at the scenarios' own settings (`stress_all_4ns_seed3`, known) |
| Murphi models, 15 configurations | `make model` | pass in 16 minutes on one thread, up to 7,171,213 states |
| Worst setup slack after synthesis, slow corner, 450 MHz, every unit of the large build alone | `make synth` | +126 ps (frame_stats) to +1,087 ps; on the current RTL sorter +414.9 ps, ingress +773.6 ps, dma +847.2 ps |
| Whole large build after synthesis, unit tops kept apart, slow corner, 450 MHz | `make synth` (`top_large`) | 1,237,870 cells, 72 macros, 172,091 um^2, worst slack +423.4 ps |
| Whole small build after synthesis, unit tops kept apart, slow corner, 450 MHz | `make synth` (`top_small`) | 539,930 cells, 12 macros, 75,216 um^2, worst slack +505.9 ps |
| Ingress layout (large build), after extraction, 9,027 cells | `make pnr` | passes: routed, no DRC violation, setup +709.5 ps (WC) and +802.5 ps (BC), hold +59.2 ps (WC) and +10.6 ps (BC), on the ingress before the held drops |
| Decay, ctrl and dma layouts (large build) | `make pnr` | not passed, see known issues |
| Gate-level `regs_strobe` on the small build netlist, from X | `make gate` (`--only reset`) | passes, 3,012 cycles, every control output known from the first edge out of reset |
| Gate-level `gate_singles` on the small build netlist (539,918 cells) in Verilator, flattened to the Liberty functions of the cells | `make gate` (`--only singles`) | passes, 24,040 cycles, 386 singles, 21 list-mode records and one frame against the model |

## Known issues

Each line is a missed target, a failing check, a weakness or a feature not yet built.

1. Each link holds up to 4 drops stamped ahead of local time until local time passes them, so a stop counts
   the ones at or after the stop time as `range` in the last frame (`stop_ahead_drops`, `ingress`). A drop
   that finds the 4 held is counted at once and keeps its own outcome even if the stop then falls before
   its stamp. Removing that needs a stall of up to 2^24 ticks or a larger store. Such drops, and dead
   ticks filed in the frame after the last frame, are refiled one drop per cycle at a stop, so many of
   them lengthen the stop. A link that takes a single or heartbeat in every cycle gives up one port cycle
   (TREADY low) for each held drop that falls due (`busy_held_drops`), although the architecture promised
   that a detector is never stalled. Only a link far beyond its rated rate sees this.
2. At the rated 256 Mcps with every single qualified and every pair accepted, `stress_all_4ns_seed3`
   (a sweep seed, known-failing) has a burst on link 16 meet a sorter backlog of about 2,000 cycles. Its
   FIFO is full for 87 cycles and one single is lost as `overflow`, where the architecture asks the merge
   and sorter to lose no single in the stress scan. The cause is the sorter rate of item 3.
3. The sorter sustains about 0.75 items per cycle when every item is a qualified single with uniform gaps
   (about 0.67 with Poisson gaps), because the window stage moves one delayed window per cycle. The
   reference scan (0.57 per cycle) is met, but the sorter refuses the merge often. A delayed move waits one
   cycle when its oldest entry may still be open or no entry is free. The `sorter` throughput cases are
   unchanged by it (6,002 items in 7,964 and 7,975 cycles), and its cost in bursts that fill the delayed
   buffer was not measured.
4. After an apply that shortens `WINDOW`, a delayed window can end before one opened ahead of it. A move
   into the delayed buffer looks only at its oldest entry, so a window can be skipped although another
   entry has ended, where the specification counts only open windows. No test covers this.
5. The release bound holds only with no link silent, every link that is not lagging within `LATENESS`,
   and the sorter ready. Outside the `latency` scenarios the testbench therefore asserts it on few singles
   (none in `overflow` or `stress_all_*`, whose detectors vary their lag by up to 896 ticks and so go
   silent between words at the `SILENT_TIMEOUT` reset value of 256). In `poisson_basic_*` and
   `throughput_ref_*`, which set `SILENT_TIMEOUT` to 1024, it asserts 99.8% to 100%, stalled singles
   included. The `stress_all_*` scenarios now measure no latency at all, also not behind a sorter stall.
   Ingress drops and late singles are counted but not timed.
6. Under `all`, a window close is still held while an arrival naming its entry is being admitted, or while
   the previous single of the same entry still has pairs in the partner store. How often this delays
   outcomes at the top level is not measured. The conservation simulation waits 128 cycles after W passes
   and saw at most 61 (67 with a full queue in the sorter unit harness).
7. The record queue (64 entries in four banks of 16) and the partner store are flops, so
   `cbd_sorter_records` at the large size has about 19,100 flops against 6,700 before the partner store.
   The held drops add about 274 flops per link, 48 of them copies of local time that every link keeps.
   The DMA keeps a 16-bit arrival stamp per buffered record in flops (2,560 bits), which took the dma unit
   from 33,917 to 49,398 cells (`make synth SYNTH_RUNS=dma:cbd_dma:large`, +847.2 ps). A shorter FIFO
   of one stamp per future burst would do. A record that waits 65,536 cycles or more behind full bursts
   is timed modulo 2^16 and can be flushed up to `FLUSH_TIMEOUT` cycles late.
8. The decay factor assumes the frame start within 2^48 ticks (7.2 days) of `T_REF`, so 0 to 32
   half-lives holds only for half-lives up to 5.4 h.
9. Two properties are proved for traces of any length, by induction: no single is lost or duplicated in
    the ingress (`ingress_mark`) or in the merge (`mark`). Neither proof shows that a single leaves at
    all. Every other proof is bounded (depths in the formal proofs document), and no check reaches a
    drained state (`ingress_drain_reach` only covers one). The sorter `pairs` induction gave no answer in
    10 minutes and the merge `order` induction step fails without more window lemmas. The merge proofs
    run on a 16-bit time base (`CBD_NARROW_TIME` in `rtl/cbd_pkg.sv`), so at 56 bits the merge is only
    simulated, and the far-single assertion `a_far_single_after_stop` is off in them. The older
    `ifndef SYNTHESIS` assertions of the modules are checked by simulation only, because the proof front
    end defines `SYNTHESIS`.
10. Mutants: M018 (the apply marker one decision late) survives. No rule of the specification bounds it,
    and `dv/mutants/prove.py` shows it is not equivalent at the merge root, so it is listed as known in
    `dv/mutants/waivers.tsv` and does not fail `make mutants`. M031 (era step sign in `cbd_sorter_qual`)
    is killed by the `sorter_qual` unit test on the stage's stream clock, but was not shown to change a
    result at the block's ports. M019 and M030 are proved equivalent with Yosys (`equiv_struct`,
    `equiv_simple`, `equiv_induct`), not eqy, which did not finish on these modules. M005 and M027 are
    waived.
11. The Murphi pipeline model has a one-stage leaf and root instead of the RTL's leaf queue and compare
    stages and the root's queues and output FIFO, so its release bound (6) and hold bound (7) hold for that
    pipeline only. Its lagging leaf waits for an empty FIFO before it offers the silent bound, while the
    RTL offers it once the leaf is empty (stated in the specification, driven by the merge unit test).
12. The DMA burst checks see when a record starts to wait only at the ports of the DMA unit, and rest on
    the reading of the issue rule given in the verification document. Bursts whose records match
    ambiguously, or whose wait spans a `FLUSH_TIMEOUT` write or a bus error, are not timed. `o_irq` is
    checked as a level only where the model decides the status bits. A read and a write accepted in one
    cycle are not tested, because the testbench has one register master. With bus errors, the loss
    balance of a frame whose global counters were cut is an inequality. The specification does not bound
    how far the published W trails a silent link's bound, so a single that a reviving link takes between
    `LATENESS` and `LATENESS` + 64 ticks behind local time may be late or not, and `link_reenable_gaps`
    keeps its held words out of that band. No register places a stop, so `stop_on_boundary` steps the
    stop write across a frame boundary in 21 runs, and the model takes the stop time from the first cycle
    with TREADY low seen at the link ports.
13. The random sweep of the large-build scenarios (597 runs of `stress_all_*` and `throughput_ref_*`)
    found one failure with the scenarios' own settings (item 2). Under knobs they can fail checks that
    hold only at their own settings (a cover point, frame records lost at 37% to 50% memory stalls,
    `lossless` at windows over 760 ticks).
14. The fakeram and fakeregfile macros have one library (0.7 V, 25 C), so macro timing is not checked at
    either corner's own conditions.
15. The gate-level runs used the small-build netlist of the RTL with the held ingress drops and the
    sorter's window fixes, before the sorter's delayed-window flags, the ingress port stall for held
    drops and the DMA arrival stamps. Verilator simulates the netlist as the Liberty functions of its
    cells, which were proved equal to the Verilog models for the 61 combinational cell types but not for
    the flop. The singles run needs 6.6 GB, measures neither latency nor coverage, and checks FIFO-full
    ticks against zero because the shell ties the FIFO probes off. Icarus runs register accesses only
    (1.6 cycles per second).
16. `.ci/run` on a clean clone took 61 minutes on a machine shared with two layouts (coverage 21 minutes
    with lint, elab and formal beside it, mutants 13, tests 27), over the half-hour aim and within the
    two-hour limit. `make formal` alone took 21 minutes there, over its 15-minute aim. In that run the
    test step lost 10 unit tests to the 900 s build time-out, the same tests having passed in its coverage
    step. The build time-out is now 1800 s. The run before, on an idle machine, took 35 minutes.
17. Layout: only the ingress passes `make pnr` (routed, no DRC violation, no negative setup or hold slack
    at WC and BC), and that layout is of the ingress before the held drops and before the port clock of
    the SDC. The port clock (a virtual clock 120 ps late, as a neighbour on the same tree) made hold
    repair converge: the dma needed 3,077 buffers instead of failing after 7,011, and ctrl 712 instead of
    3,205. With it, the dma and ctrl (large) passed the clock tree and global routing with hold met at
    both corners (dma setup +534.1 ps and hold +22.4 ps, ctrl +525.2 ps and +25.5 ps), but neither had
    finished detailed routing. The dma's first routing pass ended with 6,419 violations after 91 minutes
    at 11.5 GB, and ctrl had 2,002 at 70% of its first pass after 64 minutes, when both were stopped. One latency cannot follow
    a tree at both corners, so the dma still spends about 1,700 buffers on input hold; a per-corner launch
    from a flop of the tree (`set_input_delay -reference_pin`) was checked in OpenSTA but not laid out.
    Earlier, decay failed five times in detailed routing (best: 7,923 violations after the first pass)
    and frame_stats (reduced) once. The reduced merge, acct and sorter were not laid out, and `make pnr`
    has not run as a whole. Best figures are in the synthesis document.
18. Both whole builds were synthesized on the RTL before the sorter's delayed-window flags, the ingress
    port stall and the DMA arrival stamps (small +505.9 ps, large +423.4 ps, the worst path of each in
    the sorter). Those three units were synthesized alone on the current RTL (sorter +414.9 ps, ingress
    +773.6 ps, dma +847.2 ps), the whole builds were not. The unit runs of merge and acct are older
    still, and the merge has gained only assertions since.
