Top-level verification
======================

The top-level tests drive ``cbd_top`` from a stimulus file and compare everything it leaves in host memory
and in its registers with a reference model. The model is written from the interface specification alone,
in Python and NumPy, and works at the level of transactions: it follows every word from the link port to
its outcome, pair records and frame counters, but it has no notion of pipeline stages or cycles inside the
block.

One test runs in four steps. A scenario (``dv/tests/cases/<name>.scn``) is a short hand-written text.
``dv/model/gen_stim.py`` expands it into a stimulus file (``build/top/<name>.stim``) of register accesses,
directed link words, background traffic spans, reset and sync pulses. The testbench ``dv/top/tb_cbd_top.sv``
reads the stimulus, draws the background traffic in its detector models, drives the block and writes two
files. ``build/top/<name>.out`` holds the refused words, the register responses, every record the host
model found in the two rings, the bus monitor's DMA stall count and the decision latency.
``build/top/<name>.sent.stim`` is the stimulus again with every word the block took, at the cycle of its
handshake, in place of the directed words and traffic spans. ``dv/model/check.py`` then runs
``dv/model/cbd_model.py`` on the sent stimulus and compares. The test passes only when the testbench
printed its own ``PASS`` line and the checker found no difference.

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
     - Background traffic per link, drawn by the testbench detectors: Poisson singles at ``rate`` per
       tick, heartbeats every ``heartbeat`` ticks, lateness drawn from ``lateness=lo:hi``, ``inwindow``
       share in the energy window, ``pileup`` share flagged, ASIC dead ticks, epoch words at each 40-bit
       wrap, ``quiet`` spans, and a ``seed``
   * - ``single``, ``heartbeat``, ``epoch``, ``word``, ``burst``
     - Directed words. ``single auto <link> t=..`` picks the cycle that gives the word the 100-tick lag of
       the heartbeat background, so the link stays in order
   * - ``expect lossless|latency|cover <counter>``, ``episode``
     - Directives for the checker, passed on as ``#@`` comment lines

The testbench ignores ``#@`` lines and copies them to the sent stimulus. The checker reads them:
``lossless`` requires every record and no loss counter, ``latency`` bounds the largest decision latency
in the checker as well, ``cover`` requires a counter to be nonzero in some frame, ``episode`` marks a
blocked-merge burst and ``expect`` gives a masked read value. A register write may carry the write
strobe as a seventh field (``reg <cycle> W <addr> <data> <response> <wstrb>``). Only ``regs_strobe``
uses it. Two kinds of stimulus line exist only for the testbench, and the sent stimulus drops them.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Line
     - Meaning
   * - ``timebase <cycle> <tick>``
     - The scenario expects local time to be ``tick`` at ``cycle`` and to count up from there. One line
       per reset and time load
   * - ``poisson <first> <last> <link> key=value ...``
     - One traffic span of one link, with ``seed``, ``rate``, ``heartbeat``, ``lateness``,
       ``inwindow``, ``pileup``, ``dead``, ``dead_from`` (first tick with dead ticks), ``energy``
       (window the ``inwindow`` share falls in), ``begin`` (first single time in units, -1 for none),
       ``epochs`` and ``quiet``. Spans of one link must not overlap

Top-level testbench
-------------------

Each link is driven by a behavioural detector module (``cbd_detector``). It draws its own traffic from a
seeded generator, so the words come from SystemVerilog and are not played back from a list. Within a
span it draws single times with exponential gaps at the given rate and heartbeats at a fixed period from
a random phase, and merges them in time order (a single goes ahead of a heartbeat at the same time). Each
word gets a lateness from the span's range and arrives when local time reaches its own time plus that
lateness, one word per cycle at most, so a word pushed back by the one before it lags a little more.
Before the first word whose 40-bit time has wrapped it sends an epoch word. Heartbeats carry dead ticks
from ``FRAME_START`` on. Arrivals inside a ``quiet`` span are left out, which is how a link
goes silent and revives, and a span ends when an arrival would reach its last cycle. A link with no span
running sends nothing.

The link follows AXI4-Stream. Once TVALID is high, TVALID and TDATA hold until TREADY is high at a rising
edge. A word offered while TREADY is low (outside a run, in reset, on a disabled link) therefore waits
and is taken in the first cycle TREADY rises again, and the words behind it wait in a 16-word buffer
standing in for the ASIC output buffer. A word that finds the buffer full is dropped in the detector and
never reaches the link, so the model never sees it. An epoch word dropped that way is sent again ahead
of the next word that gets in. The detectors are not reset with the block, so a word held at a reset
stays on the link.

Directed words from the scenario go into their own queue and are offered from their cycle on, ahead of
any background word due in the same cycle. They are held until taken like every other word.

Every word taken is logged with the cycle of its handshake, and every refusal as a span from the first
refused cycle to the last. The checker requires TREADY not decided low at every handshake and not
decided high at every refused cycle, and each refused span must end at the handshake of the same word
unless the run ends first.

An AXI4-Stream checker (``cbd_axis_monitor``) is bound into ``cbd_top`` on every link. Its concurrent
assertions require that TVALID never falls before the handshake, that TDATA is stable while TVALID is
high and TREADY low, that TVALID and TDATA are never X, and that TREADY is low in reset. A failed
assertion fails the test. The register slave and the AXI4 master have their own monitors.

Decision latency
~~~~~~~~~~~~~~~~

The release bound says a single reaches its decision within ``LATENESS`` + ``DELAY`` + 64 cycles of its
arrival at the link port. The probe (``cbd_latency_probe``) measures this for every single, matched by
module and timestamp, from the cycle its word is taken to the cycle its decision is seen, and fails the
test on any single above the bound. Here ``LATENESS`` is the register value when the single reached the
sorter and ``DELAY`` is the single's own setting rounded up to ticks. The log of every top-level test
gives the largest latency, the module and cycle it came from, the bound, and how many singles were
measured. The ``latency_max`` line of the ``.out`` file is the largest latency of every single whose links
kept the premise, sorter stalls included, and the checker's ``latency`` directive compares it with the
bound. The scenarios that carry it (``poisson_basic_*`` and ``throughput_ref_*``) therefore also require
the sorter to keep up.

No port and no point named in the interface specification shows a single's outcome, because outcomes are
only visible as counts in the frame records. We therefore observe the outcome event ports that feed the
accountant and the stream from the merge to the sorter.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Use
   * - ``u_merge.o_out``, ``o_out_valid`` and ``i_out_ready``
     - Each single taken by the sorter, with its module and 56-bit time, which identifies it (module and
       the low 40 bits of time match the link word). Apply markers and the W that every item carries
   * - ``u_sorter.o_events[0]``
     - ``energy``, ``pileup`` and ``window_full``, in stream order
   * - ``u_sorter.o_events[1]``
     - ``paired``, ``geometry``, ``multiple`` and ``unpaired``, in the order the prompt windows close,
       which is stream order
   * - ``g_link[n].u_ingress.o_lane`` and ``u_merge.o_event``
     - Drops at the ingress and late singles

A sorter event carries only the module, so the probe pairs it with the oldest single of that module that
can take it. It follows ``ENERGY`` and ``PILEUP`` through start and the apply markers to know which singles
qualify, since an unqualified single is decided on port 0 and a qualified one on port 0 (``window_full``)
or port 1. For a qualified single the decision is the later of its outcome event and the cycle the
sorter takes the first item whose W passes the single's time plus its ``DELAY`` and ``WINDOW``, which is
when its delayed window is resolved. That cycle is seen at the sorter input, so the few cycles of the
delayed close pipeline are not included.

The bound only holds under its premise, so a single is measured only when no link was silent and every
link's last single or heartbeat taken lay within ``LATENESS`` of local time (as the scenario expects
it) over the whole time from its arrival to its decision. Other singles are counted as outside the
premise and not asserted. A single during whose flight the sorter refused an item the merge offered is
outside the premise as well ("the sorter ready"). We do not simply take the stall cycles off its latency,
because the backlog behind a stall takes longer to clear than the stall itself. Such singles are
reported on their own line of the log, with their largest latency with and without the stall cycles. Drops at the ingress and late singles carry no time, so they are matched to the oldest
single of their link that has not reached the sorter and are counted but not measured. They only occur
when some link breaks its contract or falls silent, which takes the single outside the premise anyway. Two limits remain. A
``window_full`` single is taken to be the first qualified single of its module after the last port 0
decision, which can swap it with another single of the same module. After a decrease of ``DELAY`` a
single can wait behind an older one in the delayed check, which lengthens its measured latency.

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
A word is taken in the cycle the testbench saw its handshake, and since TREADY rises one cycle after the
start takes effect, the first word taken in a run also bounds when frames 0 and 1 opened. The stop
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
   * - Words taken and refused
     - Every handshake where TREADY is not decided low, every refused cycle where it is not decided
       high, and the refused word taken unchanged when TREADY rises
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
     - At most ``LATENESS`` + ``DELAY`` (ticks, rounded up) + 64 cycles for every single the testbench
       measures under the premise, in every scenario. With ``latency`` the same for every single whose
       links kept the premise, sorter stalls included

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
   * - ``late``, ``silent``
     - ``silent_midframe``
   * - ``order``, ``range``
     - ``order_malformed``, ``bad_epoch_link`` (``range`` and ``silent``)
   * - ``overflow``, ``fifo_full``
     - ``overflow``
   * - ``delay_skip``
     - ``apply_delay_decrease``
   * - ``pileup``
     - ``apply_energy``
   * - ``dma_stall``
     - ``dma_backpressure_10``, ``dma_backpressure_50``
   * - ``lost_ring``, ``lost_bus``, ``lost_buffer``
     - ``dma_ring_full``, ``dma_error``, ``stress_all_4ns`` and ``stress_all_16ns``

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
   * - Every scenario through the generator, the model and the checker with an ideal output, on the
       stimulus as it was before the testbench drew the traffic
     - No ambiguity in any scenario. The ``cover`` points fail there, as they should, because an ideal
       output has no stalls or losses
   * - The scenarios on ``cbd_top`` (``make test``)
     - All pass except the four listed as known-failing (``apply_delay_decrease``,
       ``silent_midframe``, ``throughput_ref_all``, ``throughput_ref_all_ready``)
   * - Decision latency (``make test``), measured singles (no link silent or behind, sorter ready)
     - 549 to 728 cycles in ``poisson_basic_*``, 469 to 766 in ``throughput_ref_*``, bound 1201
   * - Decision latency, singles behind a sorter stall
     - 735 to 770 cycles in ``poisson_basic_*``, 771 to 839 in ``throughput_ref_*``. In
       ``stress_all_*`` up to 1921 cycles (1387 without the stall cycles), outside the premise
   * - The AXI4-Stream checker against a copy of the detector that drops a refused word
     - ``reset_midtraffic`` fails on ``TVALID dropped before the handshake`` on links 3, 4 and 5
