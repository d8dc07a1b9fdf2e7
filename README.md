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
| `dv/` | Unit testbenches, the top-level testbench, the NumPy reference model, scenarios in `dv/tests/cases/`, mutants |
| `doc/` | `interface.rst` (ports, registers, records, rules), `architecture.rst`, `decay.rst`, `verification.rst`, `formal.rst`, `model.rst`, `design_review.rst`, `synthesis.rst` |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the watermark protocol and the merge pipeline |
| `syn/` | Elaboration checks, and the synthesis config and SDC for the stock OpenROAD flow |
| `sw/cbd_regs.h` | Register header for software |

## Features

- Link ingress per module: word parsing, 56-bit time extension (nearest local time until the first epoch
  word), order and malformed checks, a 64-word FIFO in a RAM wrapper with heartbeat and single holding
  registers, silence that only accepted words end, and lane events with their frame slots.
- Watermark merge: leaves with late tokens and clamps, a tree of 2-way nodes on 37-bit keys at one item
  per cycle, and a root that checks lateness on the full key, tags frames and inserts the apply and close
  markers behind their own watermarks.
- Coincidence sorter: qualification, a prompt sliding window and a delayed sliding window fed by a delay
  line, the discard, all-pairs and highest-energy policies, the module-pair acceptance table, exact
  outcome flags and a record queue that never stalls the stream.
- Accountant: time base, frame sequencer with descriptors and rebinding, the two-step close, and
  lane-fed, stream-fed and global counters in swept two-bank RAMs.
- Frame statistics and record builder, and a decay corrector with two generated constant tables and one
  word-serial multiplier.
- Output DMA with allocation and write pointers, 16-beat bursts that never cross 4 KB or the ring end, up
  to four outstanding, and error stop and recovery with exact loss counts.
- Control: the full AXI4-Lite register map, shadow settings applied at a timestamp, start, stop,
  interrupts and status counters.

## Checks

The test command is `make lint test elab`, which is what `.ci/run` runs. Other targets:

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` | yes |
| `make test` | Every test in `dv/tests.txt`: unit testbenches, the top-level scenarios against the reference model, the register header check | yes |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net | yes |
| `make mutants` | Runs the 30 mutants of `dv/mutants/mutants.tsv` | no |
| `make formal` | SymbiYosys proofs | no |
| `make model` | Murphi models (Debian package rumur) | no |
| `make synth` | Synthesis and slow-corner timing on ASAP7 at 450 MHz | no |

## Measured results

Figures are in cycles from simulation. Each names the target that measured it.

| Figure | Target | Result |
|---|---|---|
| Decision latency, 8 links at 8 Mcps, bound `LATENESS` + `DELAY` + 64 = 1201 | `make test` (`poisson_basic_*`) | 683 cycles |
| Decision latency, 32 links, reference scan | `make test` (`throughput_ref_*`) | 711 to 729 cycles |
| Reference scan, 32 links, discard and highest energy, memory ready and stalling 10% | `make test` (`throughput_ref_*`) | no single or record lost |
| DMA list-mode throughput into a memory that accepts every beat | `make test` (`dma`) | 1.00 records per cycle |
| Decay factor relative error against float64, 0 to 32 half-lives | `make test` (`decay`) | below 2^-23.17 |
| Sorter throughput with every item a qualified single | `make test` (`sorter`) | about 0.75 items per cycle |
| No pair both prompt and delayed, 4 links, 4-entry window | `make formal` | bounded, depth 19 |

## Known issues

Each line is a missed target, a failing test or a feature not yet built.

1. Under the all-pairs policy the reference scan loses about one record in 2,000 in the sorter's record
   queue, which takes four records per cycle (`throughput_ref_all`, `throughput_ref_all_ready`,
   `apply_delay_decrease`, all listed as known-failing). The losses are counted exactly.
2. The sorter sustains about 0.75 items per cycle when every item is a qualified single, because one
   delayed window moves in per cycle. The reference scan (0.57 per cycle) is met.
3. `silent_midframe` is known-failing: the silent ticks of the revived link in frame 1 are 1962 against
   2101 to 2117 in the model. The cause is not yet found.
4. A link whose words arrive in order but older than local time minus `LATENESS` keeps restarting its
   silence timer and holds the watermark for every link (found by the Murphi model).
5. At a stop, singles stamped at or after the stop time plus the close delay stay in the merge and are
   counted nowhere.
6. The decay factor assumes the frame start within 2^48 ticks (7.2 days) of `T_REF`, so 0 to 32
   half-lives holds only for half-lives up to 5.4 h.
7. The top-level testbench lowers `FRAME_LEN_MIN` to 20,000 ticks. Frames of 1 ms at full rate on the
   large build were not simulated.
8. The decision latency is measured by matching the k-th decision of a module with its k-th arrival,
   which is a lower bound on the worst single.
9. Not built yet: `make coverage`, `make pnr` and the gate-level test of the synthesized netlist.
10. The conservation checks in simulation (`formal_sim`, `formal_sim_any_order`) are known-failing: the
    check that every single of a frame is decided before its close marker leaves the sorter fires. The
    conservation proof of `make formal` has not been run to a result.
11. The merge proofs run on a narrowed copy of the package (`formal/merge/cbd_pkg_narrow.sv`, 16-bit
    times), because no engine passed step 15 in five minutes at full width.
12. Mutants: 9 of the 30 rows were run (`make mutants` on M001, M002, M003, M006, M011, M016, M017, M020,
    M025). 7 were killed and 2 survived and still need a test: M001 (DMA ring full flag held clear) and
    M006 (TREADY raised outside a run, not caught by `order_malformed`). The other 21 rows were not run,
    and `make mutants` is not yet part of CI.
13. Heartbeats take FIFO entries, so `SILENT_TIMEOUT` must be short enough (1,024 cycles at 8 Mcps) that
    the other FIFOs do not fill while a quiet link is not yet silent.
