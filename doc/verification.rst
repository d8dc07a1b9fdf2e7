Top-level verification
======================

The top-level tests drive ``cbd_top`` from a stimulus file and compare everything it leaves in host memory
and in its registers with a reference model. The model is written from the interface specification alone,
in Python and NumPy, and works at the level of transactions: it follows every word from the link port to
its outcome, pair records and frame counters, but it has no notion of pipeline stages or cycles inside the
block.

One test runs in four steps. A scenario (``dv/tests/cases/<name>.scn``) is a short hand-written text.
``dv/model/gen_stim.py`` expands it into a stimulus file (``build/top/<name>.stim``) of register accesses,
link words, reset and sync pulses. The testbench ``dv/top/tb_cbd_top.sv`` reads the stimulus, drives the
block and writes ``build/top/<name>.out`` with the refused words, the register responses, every record the
host model found in the two rings, the bus monitor's DMA stall count and the decision latency.
``dv/model/check.py`` then runs ``dv/model/cbd_model.py`` on the same stimulus and compares. The test passes
only when the testbench printed its own ``PASS`` line and the checker found no difference.

Running the tests
-----------------

``dv/model/run_top.py <name>`` does all four steps. It builds the testbench once per build into
``build/top/large/`` or ``build/top/small/`` and rebuilds it when a source is newer than the binary.
Every scenario is registered in ``dv/tests.txt``, so ``dv/run_tests.py -k <pattern>`` runs any group of
them. ``dv/model/test_model.py`` checks the model itself on small cases worked out by hand (a pair on each
window edge, a triple under each policy, the chain, a frame straddle, the decay factor against a direct
float64 formula) and runs an ideal output through the checker, once intact and once with one record
changed.

.. code-block:: sh

   python3 dv/model/run_top.py window_edge
   python3 dv/model/run_top.py window_edge --no-sim     # check the last .out again
   python3 dv/run_tests.py -k 'poisson|triple'

Scenarios
---------

A scenario lists commands, one a line, with ``#`` comments. Cycles count from the end of the initial
reset. Times of directed words are expressions in ticks in which ``L`` is the local time at the word's
cycle and ``S`` is ``FRAME_START`` of the current run, with ``u=`` adding time units.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Command
     - Meaning
   * - ``build``, ``seed``, ``end``, ``mem``, ``host``, ``mem_error``
     - Build, random seed, last cycle, and the memory and host models, as in the stimulus file
   * - ``rings <cycle> [LM_SIZE=..]``
     - Ring bases and sizes (defaults 4096 list-mode and 1024 frame records)
   * - ``set <cycle> NAME=value ...``
     - Register writes. ``ENERGY=low:high``, ``ACCEPT=all|none|same|oppositeK`` and the 40 and 49-bit
       settings by their plain names are expanded
   * - ``start <cycle> [ahead=<ticks>]``, ``stop <cycle>``
     - ``FRAME_START`` at local time plus ``ahead`` (2000 by default) and ``ENABLE``
   * - ``arm <cycle> at=<ticks> NAME=value ...``
     - Shadow writes, ``APPLY_TIME`` and ``COMMAND.ARM``
   * - ``time_load <cycle> <ticks>``, ``time_set``, ``sync <cycle> [load]``
     - Time base loads. ``load`` tells the generator that the pulse loads the time base
   * - ``write``, ``read``
     - One access. A write may give the expected response and ``strobe=``. A read may give the expected
       value, or ``mask/value``
   * - ``poisson <first> <last> ...``
     - Background traffic per link: Poisson singles at ``rate`` per tick, heartbeats every ``heartbeat``
       ticks, lateness drawn from ``lateness=lo:hi``, ``inwindow`` share in the energy window,
       ``pileup`` share flagged, ASIC dead ticks, epoch words at each 40-bit wrap, ``quiet`` spans
   * - ``single``, ``heartbeat``, ``epoch``, ``word``, ``burst``
     - Directed words. ``single auto <link> t=..`` picks the cycle that gives the word the 100-tick lag of
       the heartbeat background, so the link stays in order
   * - ``expect lossless|latency|cover <counter>``, ``episode``
     - Directives for the checker, passed on as ``#@`` comment lines

The testbench ignores ``#@`` lines. The checker reads them: ``lossless`` requires every record and no loss
counter, ``latency`` bounds the measured decision latency, ``cover`` requires a counter to be nonzero in
some frame, ``episode`` marks a blocked-merge burst and ``expect`` gives a masked read value. One stimulus
field goes beyond the shared format: a register write may carry the write strobe as a seventh field
(``reg <cycle> W <addr> <data> <response> <wstrb>``). Only ``regs_strobe`` uses it.

How the model decides
---------------------

The model never relies on the exact cycle of a step inside the block. Each such step is bracketed, and a
case whose outcome depends on where inside a bracket the step falls is reported as an ambiguity, which
fails the test. The scenario is then fixed, never the check.

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Bracket
     - Cycles
     - Used for
   * - Register write to its effect
     - 0 to 12
     - Start, stop, ``LINK_ENABLE``, ``TIME_LOAD``, arming
   * - Link port to the merge root
     - 64
     - Late singles, W estimates, release of a revived link
   * - Lane events from the link port
     - 16
     - Frame of order and overflow drops, ASIC dead ticks
   * - Silence onset and revival
     - 8
     - Silent ticks, the W of a silent link
   * - Close of frame k to the opening of frame k + 2
     - 4000
     - Frame of stale and ahead events
   * - Stop write to ``STATUS`` stopped
     - 150 to 12,000
     - ``ENABLE`` and ``TIME_LOAD`` while stopping
   * - Frame close to its records with the host
     - 12,000
     - Which frames and records must be in the output

W is estimated twice, low and high, from the accepted words of every link, each link offering its last
accepted time or, while silent, local time minus ``LATENESS``. A single is late when its time lies below
the low estimate at its arrival, on time when it lies above the high one, and ambiguous otherwise. A
single from a link that was awake cannot be passed by W during its own trip, because its link holds W
back. The same estimates give the window in which each frame closes and opens, the clearing of the armed
bit and the watermark registers.

In three places the model takes the block's behaviour as given and checks everything that follows from it.
A word offered within the bracket of a TREADY change is taken or refused as the testbench saw it. The stop
time is read from the length of the truncated frame and must lie within the bracket of the stop write, and
the decay factor of that frame is checked for the length found. A blocked link keeps more singles than its
64 FIFO entries, because the merge holds a few more, and the specification does not give that number, so
the first burst of ``overflow`` fixes it (64 to 96 accepted) and the later bursts must drop exactly the
singles beyond it.

What is checked
---------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Check
   * - Refused words
     - Exact outside the TREADY brackets
   * - Register responses and reads
     - Exact where the model can decide, including every SLVERR case. ``STATUS`` and ``IRQ_STATUS``
       bits are compared under a mask of the bits whose value is decided at the read. ``TIME_NOW`` and
       ``WMARK`` must lie in the bracket, and the ``_HI`` word must match the captured ``_LO`` read
   * - List-mode records
     - As a multiset. No record may be unknown to the model. With ``lossless`` every record of a
       finished frame must be present, otherwise records found plus those counted lost must equal the
       pairs formed, per frame, or over all frames when a bus error was forced
   * - Frame records
     - Every field of every record in order: header, times record, 19 counters per module, five global
       counters and trailer, reserved bits zero
   * - Outcomes 0 to 10, delay skips, ASIC dead ticks, statistics 16 to 19
     - Exact, and items 0 to 10 summed over the modules must equal the singles counted in the frame
   * - Corrected statistics
     - Exactly raw times ``FACTOR_MANT``
   * - Decay factor
     - Relative error below 2^-22 against float64 on the same frame start, length, ``T_REF`` and R
   * - FIFO-full ticks
     - Zero, except in ``overflow``, where they must lie between the fill of the FIFO and the unblocking
       word plus 128 cycles
   * - Silent ticks
     - Within the silence brackets, one per onset and revival
   * - Sorter stall ticks
     - Not above the frame length only
   * - DMA stall ticks
     - The frames' total must not exceed the bus monitor's count, and both are zero with a memory that
       never stalls
   * - Records lost (buffer, ring, bus)
     - Zero with ``lossless``, otherwise by conservation as above
   * - Decision latency
     - At most ``LATENESS`` + ``DELAY`` (ticks, rounded up) + 64 cycles with ``latency``

Test list
---------

Every scenario runs on the small build unless marked large.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Scenario
     - Covers
   * - ``poisson_basic_discard``, ``_all``, ``_highest``
     - 8 Mcps Poisson singles on every link with heartbeats every 64 ticks, random lateness, 60% in the
       energy window, pile-up, ASIC dead ticks, the opposite-half table, 4 ns and 250 ns, four frames and a
       truncated stop, lossless, latency
   * - ``window_edge``
     - Prompt and delayed pairs exactly on each window edge and one unit beyond, in two frames
   * - ``triple_discard``, ``_all``, ``_highest``
     - Triples and a quadruple in one window, an energy tie for highest, the highest candidate rejected
       for geometry, a triple with delayed partners and one across a frame boundary
   * - ``chain_discard``, ``_all``, ``_highest``
     - a, b at 3 ns, c at 6 ns with a 4 ns window, a longer chain with its delayed copy, a chain broken by
       an unqualified single
   * - ``frame_straddle``
     - Prompt pairs across two boundaries (one on the first unit of the frame) and a delayed pair across
       a third
   * - ``time_wrap``
     - 40-bit link time and epoch wrap mid-frame, then the 49-bit time base and 56-bit time wrap, with
       the first words of every run before any epoch word
   * - ``far_start``
     - Time base past 2^55 units, then ``FRAME_START`` 50 ms ahead, so every single is behind W
   * - ``silent_midframe``
     - One link silent mid-frame reviving with late singles, every link silent for three frames, and a
       stop with every link silent
   * - ``bad_epoch_link``
     - A link whose every word is out of order after an accepted wrong epoch goes silent, and comes back
       with a correct epoch
   * - ``order_malformed``
     - Order errors against a heartbeat and a single, a stale order error counted as ``range``,
       reserved words, bad epochs, an out-of-order heartbeat, a single at exactly the previous time
   * - ``overflow``
     - A quiet link blocks the merge while another bursts 100, 80 and 130 singles, exact drops and
       FIFO-full ticks
   * - ``dma_backpressure_10``, ``_50``
     - Memory stalling 10% and 50% of cycles across four frame switches, lossless
   * - ``dma_ring_full``
     - A 64-record list-mode ring and a slow host, records lost for a full ring
   * - ``dma_error``
     - An error response on the sixth burst with bursts outstanding, ``lost_bus``, ``DMA_ERROR`` status
       and interrupt, ``DMA_ERROR_CLEAR`` and recovery
   * - ``reset_midtraffic``
     - Reset while the detectors keep driving, a read in the first cycle after reset, a second run
   * - ``regs``
     - Reset values, access types, every SLVERR case except partial strobes, arming refusals, the time base
       by command and pulse, the sync mismatch interrupt
   * - ``regs_strobe``
     - Partial writes
   * - ``apply_energy``, ``apply_window_delay``, ``apply_policy``
     - Settings armed mid-traffic and applied by timestamp, windows ending on either side of
       ``APPLY_TIME``
   * - ``apply_frame``, ``apply_frame_next``, ``apply_decay``
     - Frame length, ``T_REF`` and R bound to the frames that start at or after ``APPLY_TIME``, an
       ``APPLY_TIME`` on a boundary, an arm that rebinds the next frame
   * - ``apply_delay_decrease``
     - ``DELAY`` lowered, so delayed windows that would open before earlier ones are skipped
   * - ``apply_stop_armed``
     - A stop after the apply marker, a stop while armed, and a start with the cancelled set
   * - ``decay_frames``
     - Three runs at 7.3 and 31.6 half-lives of a 75 s source and 2.5 half-lives of a 110 min source
   * - ``throughput_ref_discard``, ``_all``, ``_highest`` (large)
     - The reference scan of the architecture with a memory stalling 10% of cycles, lossless, latency
   * - ``throughput_ref_*_ready`` (large)
     - The same with a memory that never stalls
   * - ``stress_all_1ns``, ``_4ns``, ``_16ns`` (large)
     - Every single qualified and every pair accepted under all pairs. Outcomes are exact, so the merge
       and sorter lose nothing, and DMA losses are checked by conservation

Cover points
------------

A ``cover`` directive fails the test when its counter stays zero in every frame compared, so a scenario
cannot pass without reaching the case it exists for.

.. list-table::
   :header-rows: 1

   * - Counter
     - Scenarios
   * - ``late``
     - ``silent_midframe``
   * - ``silent``
     - ``silent_midframe``, ``bad_epoch_link``
   * - ``order``
     - ``order_malformed``
   * - ``range``
     - ``order_malformed``, ``bad_epoch_link``
   * - ``overflow``
     - ``overflow``
   * - ``fifo_full``
     - ``overflow``
   * - ``delay_skip``
     - ``apply_delay_decrease``
   * - ``pileup``
     - ``apply_energy``
   * - ``dma_stall``
     - ``dma_backpressure_10``, ``dma_backpressure_50``
   * - ``lost_ring``
     - ``dma_ring_full``
   * - ``lost_bus``
     - ``dma_error``
   * - ``lost_buffer``
     - ``stress_all_4ns``, ``stress_all_16ns``

Specification rules
-------------------

These rules are checked exactly: time extension before and after the first epoch word, epoch acceptance,
order checks, malformed counts, late singles, merge order, qualification with energy ahead of pile-up,
prompt and delayed windows with inclusive edges, the three policies with the tie rule, the acceptance
table, every outcome and its precedence, ``window_full`` and ``delay_skip``, the frame of every single,
pair and heartbeat, ``range``, frame boundaries and the binding of frame settings, the apply rules of
every setting, start and stop, truncated frames, pair and frame record formats, the decay factor and the
corrected values.

These are checked by conservation only: list-mode records lost for the buffer, the ring or a bus error
(found plus lost equals formed), and DMA stall ticks against the bus monitor. Sorter stall ticks are only
bounded.

Readings of the specification
-----------------------------

Where the specification leaves a point open, the model takes the reading below, marked with a comment in
the code. Scenarios avoid the cases where the readings would differ, except where noted.

* A link before its first word after start may or may not be silent, so silent ticks and W at start are
  bracketed between the two.
* ASIC dead ticks of a heartbeat whose frame is not open count as dead ticks in the nearest open frame.
* Silent ticks of cycles whose local time lies in no frame (before ``FRAME_START`` or after the stop time)
  count nowhere.
* A single that arrives at a full prompt window buffer gets ``window_full`` even when it is paired as a
  candidate, following the order of the outcome table.
* A time loaded by ``i_time_sync`` is known to one cycle, so a pulse while running is only checked when
  local time and ``TIME_SET`` differ by more than the write bracket.
* Register bits outside the named fields, and ``LINK_ENABLE`` and ``ACCEPT`` bits at or above
  ``NUM_LINKS``, are not compared.
* The decision latency bound holds when the lateness of a link plus its heartbeat gap stays within
  ``LATENESS``, so the generator keeps lateness below ``LATENESS`` minus 128 ticks.

Not checked
-----------

The order of list-mode records, which the specification leaves free, the exact DMA and sorter stall ticks
per frame, ``WR_PTR`` and ``RD_PTR`` values during a run, the ``DMA idle`` and ``frame closing`` status bits,
the interrupt output's edges, a ring write while running with an idle DMA, and frames still open when the
simulation ends.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``dv/model/test_model.py``
     - 14 cases pass
   * - Every scenario through the generator, the model and the checker with an ideal output
     - No ambiguity in any scenario. The ``cover`` points fail there, as they should, because an ideal
       output has no stalls or losses
   * - The scenarios on ``cbd_top``
     - Not run through ``dv/run_tests.py`` yet, because ``rtl/cbd_common.f`` does not list the units

Coverage
--------

``make coverage`` builds every test of ``dv/tests.txt`` again with Verilator line and branch coverage
(``--coverage-line``) into ``build/coverage/``, runs it, and merges the counts with ``verilator_coverage``
once per build. ``dv/coverage/report.py`` then reports lines and branches for each RTL file of the build's
file list. The top-level scenarios count toward the build they run on. A unit testbench counts toward
both builds, unless its file list sets the sizes of one build (``ctrl_small``) or a define that no build
has (``cbd_ram_macros``, which is then not counted). Known-failing tests count as well, because coverage
measures what the stimulus reached. A simulation that stops on an error writes no counts, which is
reported and allowed only for a known-failing test.

A line is hit when any coverage point Verilator places on it was reached, in any instance. A branch is
one arm of an ``if``, a ``case`` item or one side of a ``?:``, summed over the instances. Both must reach
90% in each build. The target also fails when a simulated test left no counts, when a line of a counts
file or of the exclusion list cannot be parsed, and when an exclusion matches no source line. The merged
counts and the list of missed lines and branches of each build are left in ``build/coverage/``.

Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its reason. An entry names its source
line by text rather than by number, so it follows the line as the RTL changes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - Every ``ifndef SYNTHESIS`` region
     - Assertions and their helper functions check the design and are not part of it

The cover points are read from the table under Cover points and from the logs of the coverage run. A
point is hit when its scenario carries the ``cover`` directive and the checker reported a nonzero count.
A missed point fails the target, except in a known-failing scenario, where it is listed as missed.

Measured by ``make coverage``. The per-file figures are in the target's output.

.. list-table::
   :header-rows: 1
   :widths: 16 14 22 22 26

   * - Build
     - Tests
     - Lines
     - Branches
     - Lowest files (lines, branches)
   * - large
     - 22
     - 2695 of 2799 (96.3%)
     - 725 of 754 (96.2%)
     - ``cbd_acct_sequencer`` 87.3%, 81.6%, ``cbd_acct_timebase`` 84.2%, ``cbd_merge_root`` 90.8%, 88.1%
   * - small
     - 47
     - 2733 of 2799 (97.6%)
     - 739 of 754 (98.0%)
     - ``cbd_merge_root`` 92.8%, 92.9%, ``cbd_ctrl_regs`` 93.8% of lines

All 16 cover points are hit. ``formal_sim`` and ``formal_sim_any_order`` stop on an assertion and leave
no counts, and ``cbd_ram_macros`` is not counted because no build uses the macro RAMs. The large build is
lower in the accountant because only the throughput and stress scenarios run on it, and none of them
applies settings, arms or stops in the middle of a frame.

Mutants
-------

``make mutants`` checks that the tests notice faults in the RTL. ``dv/mutants/mutants.tsv`` holds 30
one-line faults, each with the file and line it was drawn from, the old and the new text, the test that
must catch it and its unit. ``dv/mutants/draw.py`` drew the lines once with ``shuf`` from a seeded byte
stream, half from control logic and half from datapath, across the units of ``dv/mutants/units.txt``,
and applied one operator to each (``==`` to ``!=``, ``&&`` to ``||``, a reset value flipped, and so on).
The table was committed before any run. Later draws only append rows, and never take a line that is
already in the table.

For each row the runner copies ``rtl/``, ``dv/``, ``syn/`` and ``formal/`` to ``build/mutants/<id>/``,
changes the line and runs the row's test in the copy. Because the RTL keeps changing, the line is found
by its old text, taking the match nearest the recorded line number. Every test first runs on an unchanged
copy, and its run time there sets the time-out of its mutants (four times as long, at least 120 s). A row
may name several tests separated by commas, which then run in turn until one fails.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Outcome
     - Meaning
   * - killed
     - The test failed, including by its testbench's cycle watchdog
   * - survived
     - The test passed
   * - timeout
     - The test ran past its wall-clock time-out. This is no kill
   * - build-error
     - The changed RTL did not build. This is no kill, and the row is retired
   * - gone
     - The old text is no longer in the file, and the row is retired
   * - waived, equivalent
     - A survivor listed in ``dv/mutants/waivers.tsv`` with its reason, or with the equivalence proof
   * - not-run
     - The unit is switched off in ``dv/mutants/units.txt``, or its test fails on the unchanged tree

The run passes when every row is killed, waived or proved equivalent, the table holds 30 live rows and
no more than two are waived. A retired row stays in the table, so that its line is not drawn again, and
is listed with its reason in ``dv/mutants/retired.tsv``. New rows are then drawn with the same script to
keep 30. A unit is switched on only while its own tests pass. A survivor gets a new test, and its test
column is changed to name it.

Three rows survived their first run and were given new unit tests. M001 holds the DMA ring's full flag
clear for the cycle after a rewind. Inside ``cbd_dma`` that cycle never takes a record, because the error
state still blocks pushes, so the ``dma`` test drives a second ``cbd_dma_ring`` on its own through a
fill, a rewind and traffic straight after. M006 raises TREADY outside a run and is caught by ``ingress``,
which checks TREADY against reset, run and link enable on every cycle. M012 and M014 are caught by
``merge_node``, which checks the node's queues and the bound replacement against a reference model, and by
``merge_leaf``, which checks that a running leaf takes items whenever its queue has room, from the first
cycle after start.

Results of ``make mutants`` and of single-row runs, with the row's test:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Outcome
     - Rows
   * - killed (24)
     - M001 to M004, M006 to M017, M020 to M023, M025, M026, M028, M029
   * - waived (2)
     - M005 and M027, both equivalent, with the reasons in ``dv/mutants/waivers.tsv``
   * - survived (4)
     - M018, M019, M024, M030

The survivors still need a test or a proof. M019 and M024 add a loop pass at an index one past the array,
whose write is dropped, and M030 changes the reset value of ``change_c_r``, which ``change_b_r`` masks in
the first cycle after reset. All three look equivalent, but an eqy run on ``cbd_sorter_records`` proved
only 628 of its 4680 partitions in ten minutes and was stopped. M018 leaves ``apply_published_r`` clear
after the root moves W to ``APPLY_TIME``, so the apply marker goes out one decision later behind a
repeated watermark item, which no test observes.
