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
| `make pnr` | Layout of each unit through the stock flow, one at a time, each checked by `syn/check_pnr.py` (the flow ends without error, every net routed, no router DRC, no negative setup or hold slack at WC and BC, clocks at 2222 ps, a clean constraint check) | no |
| `make pnr-check` | Reads the reports of finished layouts again | no |
| `make gate` | On the synthesized small build: `regs_strobe` in Icarus from X, then the singles scenario `dv/gate/gate_singles.scn` in Verilator on the netlist flattened into the gates of the platform's Liberty functions | no |

The large build has about 1.28 million cells after synthesis and the small one about 576,000, so layout
is done unit by unit: ingress, decay, ctrl and dma at the large build, and merge, acct, frame_stats and
sorter at a reduced size (4 links, 4-entry window, 16-entry delay line), all from `syn/config.mk` and
`syn/constraint.sdc`. `cbd_top` holds only the unit instances and their wiring, so these eight layouts
cover every gate of the block.

## Measured results

Figures are in cycles from simulation unless a unit is given. Each names the target that measured it.

| Figure | Target | Result |
|---|---|---|
| Decision latency of every single, 8 links at 8 Mcps, bound `LATENESS` + `DELAY` + 64 = 1201 | `make test` (`poisson_basic_*`) | 733 to 770 cycles |
| Decision latency of every single, 32 links, reference scan | `make test` (`throughput_ref_*`) | 766 to 835 cycles (842 under `all` with every pair accepted) |
| Decision latency at the rated 256 Mcps, every single qualified and every pair accepted, bound 1201 | `make test` (`stress_all_16ns`) | 892 cycles (26,045 of 26,173 singles asserted), 3,813 sorter stall ticks |
| Stress scan under `all`, every single qualified and every pair accepted, 32 links at 8 Mcps, windows of 1, 4 and 16 ns | `make test` (`stress_all_*`) | no single lost in the merge or sorter, records beyond the bus counted exactly |
| Decision latency, 1 ms frames at 8 Mcps on all 32 links of the large build, 4 frames | `make full-frames` | 880 cycles, 778,369 singles counted |
| Reference scan, 32 links, every policy, memory ready and stalling 10% | `make test` (`throughput_ref_*`) | no single or record lost |
| Reference load under `all` with every pair accepted | `make test` (`throughput_ref_all_table`) | no single or record lost |
| Busy ticks (silent, DMA stall, ASIC dead) per frame against the model | `make test` | to the tick in every scenario (3,550 silent counters), except 12 silent counters of `lateness_long` checked within a range (known issue 13) |
| FIFO-full and sorter stall ticks per frame against the testbench's own per-cycle count | `make test` | equal in every frame of every top-level scenario, to the tick in `overflow` (3,720), `dma_backpressure_50`, `stress_all_4ns`, `throughput_ref_all` |
| DMA list-mode throughput into a memory that accepts every beat | `make test` (`dma`) | 1.00 records per cycle |
| Decay factor relative error against float64, 0 to 32 half-lives | `make test` (`decay`) | below 2^-23.17 |
| Sorter throughput with every item a qualified single | `make test` (`sorter`) | 0.979 items per cycle (`all`), 0.972 (`highest`) |
| Line and branch coverage, large build | `make coverage` | 97.6% of lines, 97.4% of branches, all 18 cover points hit |
| Line and branch coverage, small build | `make coverage` | 98.6% of lines, 98.7% of branches, all 18 cover points hit |
| Conservation, 4 links, 4-entry window (chain, sorter, merge, ingress) | `make formal` | bounded, depths 15, 15, 17, 16 |
| Ingress and merge never lose or duplicate a single, 4 links | `make formal` (`ingress_mark`, `mark`) | proved by induction, any trace length |
| Merge in key order, nothing lost or doubled, 4 links | `make formal` (`order`, `count`) | bounded, depth 20, 16-bit time base, far-ahead limit 2^6 units |
| Merge release, 4 links: a single taken behind W is decided within 18 cycles once W passes it, one taken at or ahead of W before W passes it | `make formal` (`release`, `release_ahead`, reached in `release_reach`) | bounded: `release` depth 24, checked in steps 20 to 23; `release_ahead` depth 15, checked in step 14 |
| No pair both prompt and delayed, 4 links, 4-entry window | `make formal` | bounded, depth 18 |
| Mutants | `make mutants` | 25 killed, 2 proved equivalent, 2 waived, 1 known survivor (M018), 1 retired (M024) |
| Conservation in simulation, every outcome within 128 cycles of W passing | `make test` (`formal_sim*`) | longest wait 66 cycles (`formal_sim`), 68 over the seven runs |
| Random sweep of the small-build scenarios and the conservation simulation, outside CI | `CBD_SEED`/`CBD_KNOBS` sweep in `doc/verification.rst` | 708 runs on the RTL before the local-time hold of W, 3 distinct failures, all now tests |
| Random sweep of the large-build scenarios (`stress_all_*`, `throughput_ref_*`), outside CI | `CBD_SEED`/`CBD_KNOBS` sweep in `doc/verification.rst` | 597 runs on the RTL before the local-time hold of W, one failure at the scenarios' own settings (`stress_all_4ns_seed3`, which now passes) |
| Murphi models, 15 configurations, without the hold of W behind local time | `make model` | pass in 16 minutes on one thread, up to 7,171,213 states (not rerun since the hold) |
| Worst setup slack after synthesis, slow corner, 450 MHz, every unit of the large build alone | `make synth` | +126 ps (frame_stats) to +1,087 ps; on the current RTL sorter +364.4 ps (268,369 cells), ingress +773.5 ps, merge +603.2 ps, acct +941.7 ps, ctrl +1,063.2 ps, dma +847.2 ps |
| Whole large build after synthesis, unit tops kept apart, slow corner, 450 MHz | `make synth` (`top_large`) | 1,276,363 cells, 72 macros, 177,399 um^2, worst slack +345.4 ps |
| Whole small build after synthesis, unit tops kept apart, slow corner, 450 MHz | `make synth` (`top_small`) | 575,527 cells, 12 macros, 79,823 um^2, worst slack +434.7 ps |
| Layout, ingress (large), 12,299 cells, slack after extraction | `make pnr` (`ingress`) | passes: setup +713.904 ps (WC) and +805.884 ps (BC), hold +47.726 ps (WC) and +0.487 ps (BC) |
| Layout, decay (large), 22,778 cells | `make pnr` (`decay`) | passes: setup +479.600 ps and +738.002 ps, hold +99.611 ps and +50.571 ps |
| Layout, ctrl (large), 29,878 cells | `make pnr` (`ctrl`) | passes: setup +568.374 ps and +737.338 ps, hold +66.865 ps and +21.419 ps |
| Layout, dma (large), 54,834 cells | `make pnr` (`dma`), routing continued from its global route | passes: setup +468.118 ps and +721.399 ps, hold +82.048 ps and +6.137 ps |
| Layout, merge (reduced), 42,954 cells | `make pnr` (`merge`) | passes: setup +461.637 ps and +671.428 ps, hold +51.025 ps and +26.908 ps |
| Layout, frame_stats (reduced), 44,697 cells | `make pnr` (`frame_stats`) | passes: setup +47.082 ps and +687.607 ps, hold +131.527 ps and +39.838 ps |
| Layout, acct (reduced), 89,431 cells | `make pnr` (`acct`) at 8873e8c, earlier check | passed: setup +453.1 ps and +1,005.2 ps, hold +50.2 ps and +23.0 ps; not laid out again (known issue 18) |
| Layout, sorter (reduced), 114,006 cells | `make pnr` (`sorter`) at 8873e8c, earlier check | passed: setup +73.9 ps and +695.1 ps, hold +87.7 ps and +39.3 ps; not laid out again (known issue 18) |
| Gate-level `regs_strobe` on the small build netlist, from X | `make gate` (`--only reset`) | passes, 3,012 cycles, every control output known from the first edge out of reset, on older RTL (known issue 16) |
| Gate-level `gate_singles` on the small build netlist (539,918 cells) in Verilator, flattened to the Liberty functions of the cells | `make gate` (`--only singles`) | passes, 24,040 cycles, 386 singles, 21 list-mode records and one frame against the model, on older RTL (known issue 16) |

## Known issues

Each line is a missed target, a failing check, a weakness or a feature not yet built.

1. Each link holds up to 4 drops stamped ahead of local time until local time passes them, so a stop counts
   the ones at or after the stop time as `range` in the last frame (`stop_ahead_drops`, `ingress`). A drop
   that finds the 4 held is counted at once and keeps its own outcome even if the stop then falls before
   its stamp, or an arm then moves B(k+2) across it (found by reading, not tested). Removing that needs a
   stall of up to 2^24 ticks or a larger store. Such drops, and dead ticks filed in the frame after the
   last frame, are refiled one drop per cycle at a stop, so many of them lengthen the stop. A link that
   takes a single or heartbeat in every cycle gives up one port cycle (TREADY low) for each held drop that
   falls due (`busy_held_drops`), although the architecture promised that a detector is never stalled.
   Only a link far beyond its rated rate sees this.
2. Words stamped ahead of local time wait in their link until local time has passed them by more than 6
   ticks, because W is held behind local time. A lead of A ticks adds up to A + 7 cycles to the FIFO
   budget, so with another link holding W a 500-tick lead at the rated load overflows a link in about one
   case in 40 (worked in the specification, not simulated). A late single queued in the merge root behind
   a single stamped ahead of local time is counted only once local time passes that single.
3. The sorter takes 0.979 items per cycle under `all` and 0.972 under `highest` when every item is a
   qualified single (`sorter` throughput cases, 6,002 items in 6,131 and 6,176 cycles), short of one per
   cycle. Windows due for the next item move in ahead of it, up to two per cycle, but an item that still
   has two or more delayed windows due when it reaches the window stage takes a cycle for each. At the
   rated load it refuses the merge in 3,813 cycles of `stress_all_16ns`, where no single is lost or
   decided late.
4. The closes of the four oldest undecided singles go ahead of the lowest entry, so the outcome store does
   not fill with one `WINDOW`. The `sorter` unit test shows the starvation this avoids (`due_backlog`,
   `poisson_backlog`), but the top-level `window_full_backlog` gives the same stall ticks with and without
   that rule, so no top-level check tells them apart.
5. The release bound is asserted only on singles whose premise holds: no link silent and every link that
   is not lagging within `LATENESS`. `overflow`, `stress_all_1ns`, `stress_all_4ns` and
   `stress_all_4ns_seed3` measure no latency, because their detectors vary their lag by up to 896 ticks
   and so go silent between words at the `SILENT_TIMEOUT` reset value of 256. `stress_all_16ns`,
   `poisson_basic_*` and `throughput_ref_*` set `SILENT_TIMEOUT` to 1024 and assert 99.5% to 100% of
   their singles, stalled ones included. Ingress drops and late singles are counted but not timed. For a
   single stamped ahead of local time the bound counts from the cycle local time reaches its stamp, but the
   latency probe counts from its arrival at the port (no scenario sends such singles with latency
   asserted).
6. Under `all`, a window close is still held while an arrival naming its entry is being admitted, or while
   the previous single of the same entry still has pairs in the partner store. How often this delays
   outcomes at the top level is not measured. The conservation simulation waits 128 cycles after W passes
   and saw at most 68.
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
   drained state (`ingress_drain_reach` only covers one). The merge release checks are made only in
   steps 20 to 23 (`release`) and step 14 (`release_ahead`), on singles taken just after the start, with
   no silent link, arm or stop, so no proof covers a merge whose queues have filled, or a late single held
   behind a head that the local-time hold keeps. The sorter `pairs` induction gave no answer in 10 minutes
   and the merge `order` induction step fails without more window lemmas. The merge proofs run on a
   16-bit time base (`CBD_NARROW_TIME` in `rtl/cbd_pkg.sv`), so at 56 bits the merge is only simulated,
   and the far-single assertion `a_far_single_after_stop` is off in them. The older `ifndef SYNTHESIS`
   assertions of the modules are checked by simulation only, because the proof front end defines
   `SYNTHESIS`. The stand-in ingress of the merge proofs never stays silent while a word is on its way, so
   no proof covers the stop of a silent link that has just taken a word (`stop_last_singles` does in
   simulation). The ingress wrapper of the conservation simulation matches drops to dropped singles by
   frame, with the oldest as the fallback for `range`, which is a best guess rather than an exact model.
10. Mutants: M018 (the apply marker one decision late) survives. No rule of the specification bounds it,
    and `dv/mutants/prove.py` shows it is not equivalent at the merge root, so it is listed as known in
    `dv/mutants/waivers.tsv` and does not fail `make mutants`. M031 (era step sign in `cbd_sorter_qual`)
    is killed by the `sorter_qual` unit test on the stage's stream clock, but was not shown to change a
    result at the block's ports. M019 and M030 are proved equivalent with Yosys (`equiv_struct`,
    `equiv_simple`, `equiv_induct`), not eqy, which did not finish on these modules. M005 and M027 are
    waived.
11. The Murphi models have neither the hold of W behind local time nor the arm decided at the root, and
    `make model` was not run after those changes. The pipeline model has a one-stage leaf and root instead
    of the RTL's leaf queue and compare stages and the root's queues and output FIFO, so its release bound
    (6) and hold bound (7) hold for that pipeline only. Its lagging leaf waits for an empty FIFO before it
    offers the silent bound, while the RTL offers it once the leaf is empty (stated in the specification,
    driven by the merge unit test).
12. The DMA burst checks see when a record starts to wait only at the ports of the DMA unit, and rest on
    the reading of the issue rule given in the verification document. Bursts whose records match
    ambiguously, or whose wait spans a `FLUSH_TIMEOUT` write or a bus error, are not timed. `o_irq` is
    checked as a level only where the model decides the status bits. A read and a write accepted in one
    cycle are not tested, because the testbench has one register master. With bus errors, the loss
    balance of a frame whose global counters were cut is an inequality. The specification does not bound
    how far the published W trails a silent link's bound, so a single that a reviving link takes between
    `LATENESS` and `LATENESS` + 64 ticks behind local time may be late or not, and `link_reenable_gaps`
    keeps its held words out of that band. No register places a stop, so `stop_on_boundary` steps the
    stop write across a frame boundary in 21 runs. An arm that rebinds the next frame with W close to its
    `APPLY_TIME` is not tested, and a `SILENT_TIMEOUT` write during a run is not modelled as the
    specification times it (the model takes the value at the reference cycle, the specification the value
    of the cycle before).
13. Busy ticks: 12 silent tick counters of `lateness_long` are checked within a range, not to the tick,
    because W opens their frames after local time has entered them and no port shows when. Every other
    silent, DMA stall and ASIC dead tick counter is decided to the tick. FIFO-full and sorter stall ticks
    are compared with the testbench's per-cycle count, to the tick in the scenarios named in the measured
    results only.
14. The random sweeps (708 small-build and 597 large-build runs) ran on the RTL before the local-time
    hold of W, the arm at the root, the first frame view and the open-window buffers. Under knobs the
    large-build scenarios can fail checks that hold only at their own settings (a cover point, frame
    records lost at 37% to 50% memory stalls, `lossless` at windows over 760 ticks).
15. The fakeram and fakeregfile macros have one library (0.7 V, 25 C), so macro timing is not checked at
    either corner's own conditions.
16. The gate-level runs used the small-build netlist of the RTL with the held ingress drops and the
    sorter's window fixes, before the sorter's delayed-window flags, the ingress port stall for held
    drops, the DMA arrival stamps and every later change. Verilator simulates the netlist as the Liberty
    functions of its cells, which were proved equal to the Verilog models for the 61 combinational cell
    types but not for the flop. The singles run needs 6.6 GB, measures neither latency nor coverage,
    and checks FIFO-full ticks against zero because the shell ties the FIFO probes off. Icarus runs
    register accesses only (1.6 cycles per second).
17. `.ci/run` on a clean clone with an empty HOME took 33 minutes on a machine shared with two layouts
    (coverage 12 minutes with lint, elab and formal beside it, formal 17, then mutants 9 and tests 7),
    over the half-hour aim. It ran on the commit before the last one, which changed only documents and
    a comment in the SDC. Earlier runs under two layouts took up to 61 minutes, and `make formal` alone
    21.
18. Layout: `make pnr` is not shown to pass on this revision. Ingress, decay, ctrl, dma, merge and
    frame_stats pass it, each run as `make pnr PNR_RUNS=<entry>`, several at once, so plain `make pnr`
    has not run as one command (it took 9.5 hours at 8873e8c). Acct and sorter were not laid out
    again after the last change, and their figures come from `make pnr` at 8873e8c, read by the
    earlier check (slack to 0.1 ps, no clock or constraint check). Detailed routing of acct (reduced,
    89,431 cells) was killed for memory at 24.4 GB, 90% through its first pass, so on a machine of
    23.5 GiB `make pnr` can fail at acct. The sorter was stopped in detailed routing to free memory,
    and its second try was killed for memory beside the dma. The dma was routed from its global route
    after a stop for memory. Hold repair times the clock tree with the wire estimate, while extraction
    puts it up to 58 ps earlier at BC, so register-to-output hold loses slack after repair.
    Frame_stats and decay repair to a 70 ps margin for that reason, and the ingress keeps only
    0.487 ps of BC hold on `o_item_valid` at 20 ps. The port clock's 120 ps is later than the
    earliest extracted flop clock of decay (63.6 ps), frame_stats (93.8 ps) and ingress (97.2 ps), so
    an input from a neighbour on an early branch is assumed up to 56 ps late. The input-to-flop hold
    slack at BC covers it in those three, but the SDC does not model it, and dma, acct and sorter
    were not read. The neighbour's capture for output hold is assumed at 120 ps, and the 50 ps minimum
    output delay must cover its hold time and the skew between the two trees, which no layout checks.
    The block is laid out unit by unit, merge, acct, frame_stats and sorter at the reduced size, and
    neither whole build is laid out.
19. Both whole builds meet 450 MHz at the slow corner after synthesis on the current RTL (small +434.7 ps,
    large +345.4 ps, the worst path of each in the sorter), but the margin is timing before placement
    and routing, and the sorter, merge and acct have never been laid out at full size.
