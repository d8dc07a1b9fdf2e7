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
files. ``build/top/<name>.out`` holds the refused words, the TREADY edges of every link, the register
responses, every record the host model found in the two rings, the bus monitor's DMA stall count and the
decision latency.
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
float64 formula, the silent tick rule, a lagging link, singles after a stop, the ports around reset,
the filing of DMA stall cycles and an arm inside the bracket of W) and runs an ideal output through the
checker, once intact and once with one record changed.

.. code-block:: sh

   python3 dv/model/run_top.py window_edge
   python3 dv/model/run_top.py window_edge --no-sim     # check the last .out again
   python3 dv/run_tests.py -k 'poisson|triple'

A failing scenario prints ``FAIL <name> (N differences)`` and the first 25 of them, the testbench's own
failure lines first, marked ``testbench:``, and then the checker's. The checker runs also when the
testbench reports a failure, so that every difference is listed.

A test marked ``known`` in ``dv/tests.txt`` must fail exactly as ``dv/tests/known/<name>.txt`` lists, one
difference a line as the runner prints it. It is then reported as known-failing and not counted. A new
difference, a missing one, another figure in one, or more differences than are printed make it count as
a failed test like any other. A known test that passes is reported as known now passing, so that its mark
and its list are removed.

Random sweeps
~~~~~~~~~~~~~

Every scenario keeps its own seeds, so the suite draws the same traffic on every run. For a random
regression outside the suite, ``gen_stim.py`` reads two environment variables. ``CBD_SEED=n`` adds 1000 n
to the ``seed`` line, to every ``seed=`` of the ``poisson`` and ``dense`` commands and to the seed of the
``mem`` line, so resets placed with ``spread=`` move too. The scenario is otherwise unchanged.
``CBD_KNOBS=1`` also draws from the same seed a factor of 0.25 to 1 on every traffic rate, the upper end
of the lateness range (for spans that give no ``lateness=`` of their own), ``WINDOW``, ``DELAY`` and
``POLICY`` in every ``set`` line, and memory stalls of 1 to 50 % of cycles. The drawn values are written
in a comment near the top of the stimulus. Knobs suit only the scenarios whose checks do not depend on
their settings (``poisson_basic_*``, ``dma_backpressure_*``, ``stop_rerun``, ``reset_midtraffic``,
``silent_midframe`` and ``lagging_link``). A scenario with directed words placed around a window or a
delay will fail under knobs for reasons of its own.

We run one seed at a time and keep the files of every failure, since the next run overwrites them.

.. code-block:: sh

   for seed in $(seq 1 40); do
     CBD_SEED=$seed CBD_KNOBS=1 python3 dv/model/run_top.py stop_rerun > build/top/sweep.log ||
       { mkdir -p build/sweep/$seed && cp build/top/stop_rerun.* build/top/sweep.log build/sweep/$seed/; }
   done

A failing seed becomes a scenario of its own. Copy the scenario and add 1000 n to its seeds, and write
the drawn knob values into its ``set``, ``poisson`` and ``mem`` lines. For example, ``overflow_phase``
is ``overflow`` at ``CBD_SEED=1013`` (``seed 1013101``), cut to its first two bursts.

The formal simulation tests take another stream with ``+verilator+seed+N``. Once
``dv/run_tests.py -k formal_sim`` has built them, any seed runs on the binary directly.

.. code-block:: sh

   build/test/formal_sim/obj/Vtb_cbd_conservation +verilator+rand+reset+2 +name=formal_sim +verilator+seed+101

Three sweep failures are kept as tests. In ``overflow_phase`` the second burst comes half a heartbeat
period later than the first relative to the other links, and the storage behind the blocked link differs
by one word between the bursts, so a capacity fitted once from the first burst predicted one drop too
many. The checker now decides every burst single from the FIFO occupancy the testbench saw. In
``stop_delay_skip`` a single stamped past the stop time reached the sorter with the last slot and pulled
the delay line into the delayed buffer at once, so five singles were counted under ``delay_skip``. The
sorter now makes the windows that end before an incoming one due first. In ``formal_sim_seed196`` the
simulation check held a frame k+1 single whose window was open across the close point to the frame k
close marker. The proof holds only the closing bank's singles to the marker, and the simulation check
now does the same. All three pass.

The large-build scenarios (``stress_all_*`` and ``throughput_ref_*``) were swept in the same way, three
simulations at a time on one build of the large testbench. Seeds divisible by 3 ran without knobs and
the others with them, so a seed drew the same knobs in every scenario. Seeds 1 to 73 ran, 597 runs in
all, and the table counts completed runs.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 10 36

   * - Scenarios
     - Knobs
     - Runs
     - Passed
     - Failed
   * - ``throughput_ref_*`` (7)
     - no
     - 133
     - 133
     - none
   * - ``throughput_ref_*`` (7)
     - yes
     - 280
     - 270
     - 10 (frame records lost in 4, and list-mode records as well in 6)
   * - ``stress_all_*`` (3)
     - no
     - 60
     - 59
     - 1 (``stress_all_4ns`` at seed 3)
   * - ``stress_all_*`` (3)
     - yes
     - 124
     - 33
     - 91 (the cover point alone in 66, frame records lost in 25)

Most knob failures come from checks that hold only at the scenario's own settings. Under a lower
rate, a narrower window or another policy, ``stress_all_4ns`` and ``_16ns`` record no buffer loss and
miss their ``lost_buffer`` cover point. Memory stalls of 37 to 50% of cycles let the frame record
buffer overflow, which the scenarios do not allow, and ``FRAMES_WRITTEN`` then reads low. Windows of
761 to 1011 ticks under ``all`` also lose list-mode records in the ``throughput_ref_*`` scenarios,
whose ``lossless`` does not allow it. We checked every such run again with ``frame_loss`` added, and
``lossless`` removed where list-mode records were lost, and each passed except for the ``FRAMES_WRITTEN`` read and the cover point, so
found plus lost records balance the pairs formed in all of them.

The one other failure is kept as ``stress_all_4ns_seed3``. It is ``stress_all_4ns`` at ``CBD_SEED=3``
without knobs, at the rated 256 Mcps with every single qualified and every pair accepted. In the sweep a
burst on link 16 met a sorter backlog, its FIFO filled, and singles were dropped as ``overflow``. With
the delayed windows that move in ahead of their item (architecture document, section Coincidence
sorter), the sorter refuses the merge in 3,716 cycles of the run, no FIFO fills, and the test passes.

``reset_one_cycle`` was swept without knobs at seeds 1 to 60. Seed 29 found a single lost at a stop,
taken by a silent link in the cycle before its stop cycle. The link ended its stream before the word
reached its FIFO. It is kept as ``reset_one_cycle_seed29`` beside the directed ``stop_last_singles``, and
both pass since the ingress holds a stopped link out of silence while a word is on its way.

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
   * - ``arm_near <cycle> lead=<ticks> NAME=value ...``
     - Shadow writes and ``APPLY_TIME_HI``, then an arm that the testbench places ``lead`` ticks past
       the W it reads (see below)
   * - ``time_load <cycle> <ticks>``, ``time_set``, ``sync <cycle> [load]``
     - Time base loads. ``load`` tells the generator that the pulse loads the time base
   * - ``reset <cycle> <cycles> [spread=<cycles>]``
     - ``i_rst_n`` low for the given number of cycles. With ``spread`` the reset begins in a cycle drawn
       from ``cycle`` to ``cycle`` + ``spread`` by the scenario seed and the given cycle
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
       the heartbeat background, so the link stays in order. A single or heartbeat with ``rise=<n>``
       is offered n cycles after the first rise of its link's TREADY at or after its cycle, and ``L``
       in its time is the local time of that cycle
   * - ``dense <cycle> <count> lead=.. partners=6:10``
     - A run of qualified arrivals, each with a set number of accepted prompt partners, spaced by
       unqualified fillers so that each arrival comes as many stream items after the previous one as
       that one formed pairs, plus ``lead``
   * - ``expect lossless|latency|run_total|accept_first|busy_exact|cover <counter>``,
       ``expect frame_loss|bus_frame_loss``, ``expect reset_outstanding <cycle>``,
       ``expect timeout <s>``, ``expect irq_meet <bit>``, ``expect stop_boundary``, ``episode``
     - Directives for the checker, passed on as ``#@`` comment lines

The testbench ignores ``#@`` lines and copies them to the sent stimulus. The checker reads them:
``lossless`` requires every record and no loss counter, ``latency`` bounds the largest decision latency
in the checker as well, ``cover`` requires a counter to be nonzero in some frame, ``episode`` marks a
blocked-merge burst and ``expect`` gives a masked read value. ``frame_loss`` lets frames lose records
for a full frame ring, and then each header's lost count and ``FRAME_RECORDS_LOST`` must match the
records missing from the frames found. ``bus_frame_loss`` lets a bus error cut frames, and then each
run whose last frame is complete must balance its pairs and missing frame records against the records
found and counted lost. ``irq_meet`` turns on the trial check of a clear meeting a set (see interrupt
level), and ``stop_boundary`` requires some run whose stop time was seen at the ports to stop exactly on
a frame boundary, with both frames compared. A register write may carry the write
strobe as a seventh field (``reg <cycle> W <addr> <data> <response> <wstrb>``). Only ``regs_strobe``
uses it. Four kinds of stimulus line exist only for the testbench. The sent stimulus drops the first
three and gives the accesses of the fourth in its place.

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
   * - ``rise <cycle> <link> <offset> <data>``
     - A word offered ``offset`` cycles after the first rise of the link's TREADY at or after
       ``cycle``. The time field of a single or heartbeat is added to local time in units in the cycle
       it is offered
   * - ``arm_near <cycle> <lead>``
     - Reads ``WMARK_LO``, writes ``APPLY_TIME_LO`` ``lead`` ticks past the W read and then
       ``COMMAND.ARM``, each as soon as the access before returns, and reads ``WMARK_LO`` again. The
       sent stimulus holds the four accesses with the cycles they were issued in and the data written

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
any background word due in the same cycle. They are held until taken like every other word. A word
timed from a TREADY rise joins that queue once the detector sees the rise, with its time made absolute
from the local time of its cycle. This is how ``start_first_words`` sends words in exactly the second
to eleventh cycles of a run, whose start the scenario only knows to within the write bracket.

The register master issues each access at its cycle in the stimulus, or once the access before it has
returned if that is later. The accesses of ``arm_near`` after its first have no cycle of their own and
go at once, and only they depend on a value read. The ``APPLY_TIME_LO`` written comes from the
``WMARK_LO`` read placed next to local time, which recovers the tick bits above the 25 that the low
word gives, so the W read must lie within 2^24 ticks of local time. With an idle slave the
``COMMAND.ARM`` write is issued 11 cycles after the read.

Every word taken is logged with the cycle of its handshake, and every refusal as a span from the first
refused cycle to the last. The checker requires TREADY not decided low at every handshake and not
decided high at every refused cycle, and each refused span must end at the handshake of the same word
unless the run ends first. A refused span of one cycle may also be a cycle in which the ingress closed the
port to file a held drop, and the checker takes it as such only when the link took a single or heartbeat
in each of the cycles 6 to 3 before it.

An AXI4-Stream checker (``cbd_axis_monitor``) is bound into ``cbd_top`` on every link. Its concurrent
assertions require that TVALID never falls before the handshake, that TDATA is stable while TVALID is
high and TREADY low, that TVALID and TDATA are never X, and that TREADY is low in reset. A failed
assertion fails the test. The register slave and the AXI4 master have their own monitors.

Busy ticks
~~~~~~~~~~

FIFO-full and sorter stall ticks depend on how fast the merge and the sorter drain, so the model cannot
predict them. The testbench (``cbd_busy_monitor``) counts them itself in every cycle out of reset, and the
checker files each counted cycle under the local time of that cycle, exactly as it files DMA stall
cycles. The frame windows, the cycles of the run and the open frames come from the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Ticks
     - Counted from
   * - FIFO-full
     - The ports of the FIFO RAM wrapper of each link (``g_link[n].u_ingress.u_fifo_ram``). The
       occupancy at the start of a cycle is the writes minus the reads before it, and a cycle that
       starts at 64 is a tick. The monitor fails the test when a write or read enable does not hit the
       next address in order, when a read finds the count at zero, when a write would pass 64, or
       when the count is not zero at a start (the ingress ``i_start`` port), which clears the FIFO
   * - Sorter stall
     - ``u_merge.o_out_valid`` high and ``u_merge.i_out_ready`` low
   * - DMA stall
     - The bus monitor, as above

Each count is written as spans of cycles and a total, and the spans must add up to the total. The
checker compares every frame's counter with the cycles of the spans that fall in that frame's window.
With ``busy_exact`` every counter must be decided to the tick, so a frame whose opening or closing
bracket overlaps a busy cycle fails. ``overflow``, ``dma_backpressure_50``, ``stress_all_4ns`` and
``throughput_ref_all`` carry it. The other scenarios compare against the bracket.

We read the FIFO count at the RAM ports rather than take the ``fifo_full`` bit of the lane events,
because that bit is the ingress's own decision and is what the accountant counts.

DMA bursts
~~~~~~~~~~

The bus monitor (``cbd_axi_monitor``) logs every burst of the AXI4 master: the cycle AWVALID rose, the
address handshake, AWADDR and AWLEN, the data of every beat, the WLAST cycle and the response. No port
shows when a record starts to wait in the DMA, so the monitor also logs every record handed to the DMA
at the ports of ``u_dma`` (``i_lm_valid`` for list-mode records, ``i_fr_valid`` with ``o_fr_ready`` for
frame records), with its cycle and data. The checker (``dv/model/check_bus.py``) takes the ring layout
and ``FLUSH_TIMEOUT`` of each cycle from the model's register history and checks every burst.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Rule
     - Check
   * - Form
     - AWADDR is 16-byte aligned, the burst has 1 to 16 beats, WLAST comes on the last beat and the
       burst stays within one 4 KB page
   * - Ring
     - The kind of every beat names one ring (kinds 1 and 2 list-mode, 8 to C frame), and the burst lies
       between that ring's ``BASE`` and ``BASE`` + 16 ``SIZE`` in force. A burst to a ring that is off
       fails
   * - Slot
     - Each burst starts at the slot after the previous burst of its ring, from slot 0 after reset or a
       new layout. After an error response both rings start again at the slot after their last burst
       with an OKAY response, and no burst may start between the error response and the write of
       ``COMMAND.DMA_ERROR_CLEAR``
   * - Records
     - The beats of each ring are the records handed to the DMA for that ring, unchanged and in order,
       with the lost ones left out
   * - Issue time
     - Every burst rises no earlier than the cycle after it is due, and no later than the cycle after
       the first free cycle from then, one burst of the other ring excepted. A burst with fewer than 16
       beats that does not end on a 4 KB boundary or at the end of the ring must not be issued while 16
       records were waiting. A burst that ends there cannot grow, and it may rise from the cycle after
       its last record is in the buffer
   * - Turns
     - A burst that follows a burst of the same ring must not rise after a burst of the other ring was
       due

The specification says when a burst is issued but not how the DMA samples its buffer, so we read it
as follows. A record handed over in cycle c is in the buffer from cycle c + 1. A burst is due in the
first cycle in which 16 records of its ring are in the buffer, or in which its oldest record has been
there for ``FLUSH_TIMEOUT`` cycles, counting that cycle. A decision in a cycle sees only the handshakes
of earlier cycles, and AWVALID rises in the next cycle. A cycle is free when AWVALID is low, fewer than
four bursts are outstanding and the DMA is not stopped by an error. For example, with ``FLUSH_TIMEOUT``
40, one record handed over in cycle 10,000 and an idle bus, AWVALID must rise in cycle 10,041 exactly.
``FLUSH_TIMEOUT`` 0 and 1 both make a record due in cycle c + 1.

A burst that reaches a 4 KB boundary or the end of the ring cannot grow, and the interface specification
lets it go as soon as its records are waiting. In ``apply_energy`` three records handed over in cycles
15,879, 15,880 and 15,885 fill the slots up to 0x101000 and go as one burst in cycle 15,887, long before
``FLUSH_TIMEOUT`` 256 has passed.

The part burst left behind a backlog is timed from its oldest record. In ``dma_flush_backlog`` twelve
records wait from cycle 6,350 behind a memory stalling half the cycles, the last full burst goes in cycle
6,478, and AWVALID of the part burst rises in cycle 6,607, the first cycle the rule allows. Before the
ring kept arrival stamps, it rose in cycle 6,734, ``FLUSH_TIMEOUT`` after the last full burst.

A burst is not timed when its oldest record, or the sixteenth record from it, could stand for more than
one handed record (equal records of which some were lost), when a write to ``FLUSH_TIMEOUT`` or an error
response falls between its oldest record and its issue, when a reset or the end of the simulation cut its
data before WLAST, or when the model leaves the ring layout open. The log gives the bursts placed and
timed, the turns checked and every such case.

Interrupt level
~~~~~~~~~~~~~~~

The testbench logs every rise and fall of ``o_irq``. The checker builds each ``IRQ_STATUS`` bit from the
model's brackets, except that a write to ``IRQ_STATUS`` or ``IRQ_ENABLE`` takes effect between the
cycle after its address and data handshakes and its response. In every cycle in which an enabled bit
must be set, ``o_irq`` must be high, and in every cycle in which no enabled bit can be set it must be
low. The specification makes ``o_irq`` the OR of the enabled bits, so no latency is allowed. Cycles that
the brackets leave open, and the reset cycles, are not checked, and the log gives the cycles decided.
``DMA_ERROR`` under a forced bus error, and frame written and frame record lost with ``frame_loss`` or
``bus_frame_loss``, are left open, because the model does not time them.

A clear meeting a set of the same bit is placed in ``irq_clear_meets_set``. The ``SYNC_MISMATCH``
interrupt is enabled and 25 trials each write ``IRQ_STATUS`` to clear it, with a mismatching
``i_time_sync`` pulse moved one cycle per trial from 12 cycles before the write to 12 after. Every trial
starts with the bit clear and ends with a read. With the ``irq_meet`` directive, every trial whose read
finds the bit clear must show a rise and fall of ``o_irq``, so no set was lost. The fall comes at the same
offset from the write in all of them, and one trial must rise exactly at that offset and stay high.
That is the trial in which the set and the clear meet, and the bit stays set as the specification
requires.

The host model learns of every ring layout write that the register stimulus gets OKAY for, and reads the
layout again when one came, also during its own reads. So it follows a layout written back to its old
value, and a ``BASE`` is never read half old and half new.

Decision latency
~~~~~~~~~~~~~~~~

The release bound says a single reaches its decision within ``LATENESS`` + ``DELAY`` + 64 cycles of its
arrival at the link port. The probe (``cbd_latency_probe``) measures this for every single, matched by
module and timestamp, from the cycle its word is taken to the cycle its decision is seen, and fails the
test on any single above the bound. Here ``LATENESS`` is the register value when the single reached the
sorter and ``DELAY`` is the single's own setting rounded up to ticks. The log of every top-level test
gives the largest latency, the module and cycle it came from, the bound, and how many singles were
measured, and the share of the singles taken that were asserted. The ``latency_max`` line of the
``.out`` file is the largest latency of every single whose links kept the premise, and the checker's
``latency`` directive compares it with the bound as well. The scenarios that carry it are
``poisson_basic_*``, ``throughput_ref_*`` and ``stress_all_16ns``. Their detectors lag each word by up to
896 ticks at random, so a link's words can arrive 960 cycles apart. They write ``SILENT_TIMEOUT`` 1024,
because at the reset value of 256 such links fall silent between words and few singles keep the premise.
The other ``stress_all_*`` scenarios keep the reset value and so measure no latency.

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
     - Drops at the ingress and late singles, and the silent bit of each link

A sorter event carries only the module, so the probe pairs it with the oldest single of that module that
can take it. It follows ``ENERGY`` and ``PILEUP`` through start and the apply markers to know which singles
qualify, since an unqualified single is decided on port 0 and a qualified one on port 0 (``window_full``)
or port 1. For a qualified single the decision is the later of its outcome event and the cycle the
sorter takes the first item whose W passes the single's time plus its ``DELAY`` and ``WINDOW``, which is
when its delayed window is resolved. That cycle is seen at the sorter input, so the few cycles of the
delayed close pipeline are not included.

The bound promises a decision in time only with no link silent and every link that is not lagging
within ``LATENESS`` of local time, and we read both over the whole time from the single's arrival to its
decision. A single is therefore asserted when, from its arrival to its decision, no link was silent and
every link that was not lagging had its last single or heartbeat within ``LATENESS`` of local time (as
the scenario expects it). A sorter that refuses the merge does not take a single out of the bound.

The last condition matters most. A link that goes quiet without going silent holds W at its last bound
until it lags or falls silent, which can take ``SILENT_TIMEOUT`` cycles. In ``overflow`` a quiet link
holds link 1's singles for about 1,300 cycles while no link is silent, against a bound of 1,201. A
lagging link offers the silent bound and holds W no longer, so the other links' singles are asserted
again once it lags.
The probe follows the lagging rule from the link ports and the ``SILENT_TIMEOUT`` writes, and takes the
lag to start 8 cycles late, because the block follows the rule within 8 cycles.

Singles that wait behind a sorter stall are asserted like every other single. They are also reported
on their own line of the log, with their largest latency with and without the stall cycles, because the
backlog behind a stall shows how far the sorter rate falls short. The stall cycles are not a measure of
the delay, since the backlog takes longer to clear than the stall itself.

Drops at the ingress and late singles carry no time, so they are matched to the oldest single of their
link that has not reached the sorter and are counted but not measured. They only occur when some link
breaks its contract or falls silent, which takes the single outside the premise anyway. Two limits
remain. A ``window_full`` single is taken to be the first qualified single of its module after the last
port 0 decision, which can swap it with another single of the same module. After a decrease of
``DELAY`` a single can wait behind an older one in the delayed check, which lengthens its measured
latency.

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
   * - Silence onset and revival in the merge
     - 8
     - The W of a silent link
   * - Lagging onset and end
     - 8
     - The W of a lagging link and its late singles, as the specification allows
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
accepted time or, while silent or lagging, local time minus ``LATENESS``. While a revived link may still be
offering the silent bound, the high estimate takes the larger of that and the link's new words, because a
healthy link revives with words well above the silent bound. Both estimates are held before local time
minus 6 ticks until the stop, as W is, and the low one gives that hold 64 cycles to follow local time, so
links that stamp ahead of local time move neither estimate past it. A single is late when its time lies below
the low estimate at its arrival, on time when it lies above the high one, and ambiguous otherwise. A
single from a link that was awake and not lagging cannot be passed by W during its own trip, because its
link holds W back. The floor is the low estimate in the cycle the single was taken, since the root checks
it only after that.

A single from a link that revives, after silence, a disable or lagging, is also on time when it lies at
or above local time minus ``LATENESS`` in its take cycle, whatever the other links offer. W never passes
its own link's offers, which are its bound from words in order before it and the silent bound, and the
silent bound can be offered for at most 8 cycles after the take. With ``LATENESS`` 1024, a single held
by a disabled link and taken 1000 ticks behind local time is therefore released, one taken 1100 ticks
behind is late by the low estimate, and one taken 1050 ticks behind is ambiguous (see the readings
below). The same estimates give the window in which each frame closes and opens, the clearing of the armed
bit and the watermark registers.

Silent and DMA stall ticks are not bracketed. The model files the tick of cycle c under the local time
of that cycle and counts silent ticks from the cycles that took words restarting the silence timer. A link
is silent from the cycle after it has waited ``SILENT_TIMEOUT`` cycles through the cycle that takes the
next such word, and from a disable through its next such word. With ``SILENT_TIMEOUT`` 1024 and words at
cycles 5000 and 9000, cycles 6025 to 9000 are silent (2976 ticks). DMA stall ticks are counted the same
way from the testbench's ``dma_stall`` lines.

The other inputs of the count come from the TREADY edges that the testbench records on every link, never
from a write bracket. The first cycle of a run is the cycle in which TREADY of the enabled links rises
after the start write, and it is the reference cycle of a link that has taken no word yet. A
``LINK_ENABLE`` write that clears a link's bit makes the link silent from the cycle its TREADY falls, and
one that sets it again ends the disable in the cycle TREADY rises. A fall followed by a rise in the next
cycle is the ingress closing the port for a held drop and is not taken for a disable. The stop cycle is
the cycle in which TREADY of the enabled links falls after the stop write. No stream ends before it, so
the high estimate of W reaches the stop bound no earlier, and a frame that ends just before the stop is
counted to its last cycle. The local time of the stop cycle is the stop time, which is the end of the
truncated frame as found, so the stop also gives the local time of every cycle of the run. That is how
a run after a ``COMMAND.TIME_LOAD``, whose own effect no port shows, is counted to the tick. In a run
without a time load the two must agree exactly, and otherwise within the write bracket. An edge that is
missing where the model needs one is reported as an error.

A silent tick counter that the model still leaves as a range fails the test, with one exception. A tick
counts only while its frame is open, and a frame opens and closes when W passes its edges, which no port
shows. When W trails local time by more than a frame, as in ``lateness_long``, frame k opens after local
time has entered it, and the count of a link that is silent then is left open between the two
estimates of W. The log gives the counters decided to the tick and those left open this way.

A reset ends the run and empties the block, so only what reached the host before it is compared, and
a frame is required only when its records had time to settle before the reset. A stop write followed
by a reset more than 12 cycles later has taken effect, so the run keeps its truncated last frame, and its
records are compared as far as they were written. For a reset that comes sooner the model takes the run
as not stopped, which changes no record the host can have by then. The testbench drops a register
access that a reset cut before its response, and the checker takes a missing access as cut when a
reset began between its cycle and the issue of the next access that completed.

The directives of the stop, reset and long-frame scenarios work as follows. ``run_total`` requires items
0 to 10 over every frame of a run to equal the singles that the link ports took in that run, counted
from the stimulus and the refused words. ``accept_first`` requires every register access issued in the first cycle after a reset to be taken in
that cycle, and ``reset_outstanding <cycle>`` requires the reset that begins in that cycle to come with
AXI4 bursts outstanding. The testbench holds every write response back for the 2000 cycles before that
reset, so each burst whose address is taken in that time is still owed when the reset begins, and it fails
the test if none is. The scenario therefore does not depend on when the DMA happens to write. Both
directives read testbench output lines that are listed below with ``dma_stall``. ``timeout`` gives a long scenario more
than the usual 600 s.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Testbench output line
     - Meaning
   * - ``dma_stall <first> <last>``
     - A run of cycles in which ``o_axi_awvalid`` or ``o_axi_wvalid`` is high with its ready low
   * - ``axil_accept <issue> <address> <data> <response>``
     - The cycles of the address handshake, of the W or R handshake and of the B or R handshake of the
       register access issued in ``issue``
   * - ``reset_outstanding <cycle> <bursts>``
     - AXI4 bursts whose address was taken and whose response had not returned when a reset began,
       one line for every reset after the first
   * - ``fifo_full <link> <first> <last>``, ``fifo_full_ticks <link> <ticks>``
     - A run of cycles in which the link FIFO held 64 words at the start of the cycle, and the total
       per link
   * - ``sorter_stall <first> <last>``, ``sorter_stall_ticks <ticks>``
     - A run of cycles in which the merge offered an item and the sorter did not take it, and the total
   * - ``dma_in <cycle> <ring> <record>``
     - A record handed to the DMA, ring 0 list-mode and 1 frame
   * - ``burst <rise> <address cycle> <AWADDR> <beats> <WLAST cycle> <response cycle> <BRESP>``,
       ``beat <data>``, ``dma_bursts <count>``
     - Every burst in address order, followed by its beats, and the number of bursts. A cycle the
       burst never reached before a reset is -1
   * - ``irq_rise <cycle>``, ``irq_fall <cycle>``, ``irq_falls <count>``
     - The first cycle of each level of ``o_irq``, and the number of falls
   * - ``busy_exact``
     - The scenario carries ``expect busy_exact``, so every FIFO-full and sorter stall counter must be
       decided to the tick. The testbench takes this directive out of the sent stimulus
   * - ``tready <cycle> <link> <level>``, ``tready_edges <count>``
     - The first cycle of each level of TREADY on a link, from low at cycle 0, and the number of such
       lines. A missing count or a count that does not match the lines fails the test

The ``dma_stall`` lines must cover exactly the cycles of the bus monitor's ``dma_stall_ticks`` total, and a
run with no stall has none. Without an ``axil_accept`` or ``reset_outstanding`` line the directive that
needs it fails.

In four places the model takes the block's behaviour as given and checks everything that follows from it.
A word is taken in the cycle the testbench saw its handshake, and the first cycle of a run, from which
frames 0 and 1 count their ticks, is the cycle the testbench saw TREADY rise. The stop
time is read from the length of the truncated frame and must lie within the bracket of the stop write, and
the decay factor of that frame is checked for the length found. When a link took a word in the cycle
before and has its next word refused from a cycle inside the bracket, that cycle is the first with TREADY
low, and the model takes the stop time from it exactly (unless a ``LINK_ENABLE`` write is near). A blocked link keeps more singles than its
64 FIFO entries, because the merge holds a few more words, and how many of them are singles depends on
the heartbeats held with them. The specification does not give that number, so the checker decides each
burst single by the FIFO occupancy the testbench saw when the single was written. The cycles from taking
a single to writing it are fitted once, from the drops of the first burst (0 to 16), and every later
burst must then drop exactly the singles that find the FIFO full while the ingress already holds one.
The ingress keeps one single that finds the FIFO full and writes it at the first free entry, which the
specification allows as its ingress storage. A single written in the cycle that entry frees finds it
taken and is kept in turn. We see this in ``stop_ahead_drops``, where the singles come 40 cycles apart
and the first one after the FIFO fills is kept although no entry frees for over 400 cycles.

An arm is refused when ``APPLY_TIME`` is not later than W in the cycle the merge takes it, and the
model knows W only to its bracket. When ``APPLY_TIME`` lies at or below the low estimate at the write,
the arm must be refused, and above the high estimate 12 cycles later it must be accepted. Between the
two either answer is legal, so the model takes the response the testbench saw and checks what follows
from it. An arm answered OKAY must then apply its set to every single at or after ``APPLY_TIME``, which
is what ``apply_near_watermark`` tests in 40 trials.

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
       counters and trailer, reserved bits zero. A frame whose records were not yet due when a reset
       ended its run may stop after any record, because reset empties the DMA
   * - Outcomes 0 to 10, delay skips, ASIC dead ticks, statistics 16 to 19
     - Exact, and items 0 to 10 summed over the modules must equal the singles counted in the frame
   * - Corrected statistics
     - Exactly raw times ``FACTOR_MANT``
   * - Decay factor
     - Relative error below 2^-22 against float64 on the same frame start, length, ``T_REF`` and R
   * - FIFO-full ticks
     - Equal per frame and module to the testbench's own count of full cycles, filed like DMA stall
       ticks. Zero in the model, except in ``overflow``, where they must also lie between the fill of
       the FIFO and the unblocking word plus 128 cycles
   * - Silent ticks
     - Exact, with the run start, the enable changes and the stop taken from the TREADY edges. Open only
       where W opens or closes the frame while the link is silent
   * - Sorter stall ticks
     - Equal per frame to the testbench's own count of refused offers, filed like DMA stall ticks
   * - DMA stall ticks
     - Exact per frame from the ``dma_stall`` lines, and zero with a memory that never stalls
   * - Singles of a run
     - With ``run_total``, items 0 to 10 over the run's frames equal the singles its ports took
   * - Ports around reset
     - TREADY is low in every reset cycle and in the first cycle after it. With ``accept_first``, the
       register slave takes an access in the first cycle after reset. The bus monitors check that no
       other port takes a transfer in reset
   * - Records lost (buffer, ring, bus)
     - Zero with ``lossless``, otherwise by conservation as above
   * - Interrupt
     - Every rise of ``o_irq`` falls where an enabled ``IRQ_STATUS`` bit may be set. A read that finds
       an enabled bit set, after one that found none, needs a rise between them. The level must be high
       or low wherever the model decides it, as under interrupt level
   * - DMA bursts
     - Form, ring, slot, records, issue time and turns of every burst, as under DMA bursts
   * - Decision latency
     - At most ``LATENESS`` + ``DELAY`` (ticks, rounded up) + 64 cycles for every single the testbench
       measures under the premise, sorter stalls included, in every scenario. With ``latency`` the checker
       compares the largest of them with the bound too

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
   * - ``dma_flush_backlog``
     - Runs of dense arrivals under all pairs into a memory stalling 50% of cycles, so that a part burst
       is left behind each backlog and must still go ``FLUSH_TIMEOUT`` after its oldest record
   * - ``dma_error``
     - An error response on the sixth burst with bursts outstanding, ``lost_bus``, ``DMA_ERROR`` status
       and interrupt, ``DMA_ERROR_CLEAR`` and recovery
   * - ``reset_midtraffic``
     - Reset while the detectors keep driving, a read in the first cycle after reset, a second run
   * - ``reset_one_cycle``
     - One-cycle resets at seeded random cycles under traffic with every interrupt enabled: one in a
       run after an earlier run of the same reset period has stopped, and three from 0 to 300 cycles
       after the ``ENABLE`` = 0 write, one of them inside frame 0. A last run checks the block after them
   * - ``reset_one_cycle_seed29``
     - ``reset_one_cycle`` at sweep seed 29, where a silent link takes a single in the cycle before the
       stop cycle
   * - ``reset_first_cycle``
     - Reset with bursts outstanding, forced by holding the write responses back for 2000 cycles
       before it, with the memory stalling 70% of cycles, link words in the last
       cycle before, the first and last reset cycles and the first cycle after, reset values read from the
       first cycle after, a one-cycle reset followed at once by a write, and a second run
   * - ``stop_rerun``
     - A stop under 8 Mcps on every link with singles stamped after the stop time and past the close point
       of the last frame, then a second run and its stop. Every single taken is counted in its run
   * - ``stop_last_singles``
     - Singles taken 1 to 6 cycles before the stop cycle on links silent until then, one of them behind a
       heartbeat, and on links with traffic, in two runs. A single offered in the stop cycle is refused
   * - ``link_reenable_gaps``
     - Each link disabled for 500 to 4000 cycles under traffic, holding two singles and a heartbeat,
       released after the short gaps and ``late`` after the long ones
   * - ``lagging_link``
     - A link whose clock stops and then runs 2500 ticks behind while it stays in order. It lags, W keeps
       moving for the other links, and its singles are counted ``late``
   * - ``dense_partners_above``
     - Runs of 40 arrivals with 6 to 10 accepted partners each under all pairs, each arrival as many stream
       items after the previous one as that one formed pairs, so the record queue loses nothing
   * - ``dense_partners_below``
     - The same one item sooner, so records are lost and written plus lost must equal the pairs formed
   * - ``full_frames_large`` (large, outside ``make test``)
     - Frames of 1 ms (``FRAME_LEN_MIN`` 450,000 ticks) at 8 Mcps on all 32 links, three frames closed by W
       and a truncated fourth, lossless, latency, every single of the run counted
   * - ``regs``
     - Reset values, access types, every SLVERR case except partial strobes, arming refusals, the time base
       by command and pulse, the sync mismatch interrupt
   * - ``regs_strobe``
     - Partial writes
   * - ``irq_clear_meets_set``
     - A clear of ``IRQ_STATUS.SYNC_MISMATCH`` meeting its set by a time sync pulse, in 25 trials one
       cycle apart
   * - ``stop_ahead_watermark``
     - Heartbeats 10 ticks past the coming stop time move W past it 500 cycles before the stop. Singles 1
       to 3 ticks past the stop time must still count ``range`` in the last frame
   * - ``stop_ahead_frame0``
     - Links stamp past the close point of frame 0 while local time is still in it, then the run stops in
       frame 0. Frame 0 must be the last frame, truncated, with the 21 singles stamped in frame 1 counted
       ``range`` and no frame 1 written
   * - ``start_first_words``
     - Heartbeats with dead ticks, a single and an order error on every link in the second to eleventh
       cycles of a run, timed from the TREADY rise. Three runs, the first after reset and the others
       after runs that ended in frame 0 and frame 1, without a reset. Dead ticks and both singles
       (``range``) must count in frame 0
   * - ``stop_on_boundary``
     - 21 runs whose stop writes step one cycle across the end of frame 0, with a heartbeat on link 0
       in every cycle around each stop. One run stops exactly on the boundary, so frame 0 closes at its
       full length and frame 1 is written with length 0, truncated
   * - ``apply_energy``, ``apply_window_delay``, ``apply_policy``
     - Settings armed mid-traffic and applied by timestamp, windows ending on either side of
       ``APPLY_TIME``
   * - ``apply_frame``, ``apply_frame_next``, ``apply_decay``
     - Frame length, ``T_REF`` and R bound to the frames that start at or after ``APPLY_TIME``, an
       ``APPLY_TIME`` on a boundary, an arm that rebinds the next frame
   * - ``apply_delay_decrease``
     - ``DELAY`` lowered, so delayed windows that would open before earlier ones are skipped
   * - ``window_full_store``
     - ``WINDOW`` lowered from 1024 units to 1 while one window of 1024 units is still open. Forty
       singles 5 units apart follow it, and their short windows end at once but stay undecided behind
       the long one. The 32nd of them and every later single up to the last unit of the long window get
       ``window_full`` with only one window open. Pairs from the first unit after the long window open
       windows again
   * - ``window_full_backlog``
     - Two runs with one ``WINDOW`` of 230 units. Each fills the prompt window buffer and then sends a
       train of 624 singles 224 units apart, first at one word per cycle on every link. In the first
       run every single of the train forms a prompt and a delayed record, so the sorter refuses the
       merge in hundreds of cycles. In the second, ``DELAY`` puts two singles in every delayed window,
       so the sorter takes a single in almost every cycle. Windows of one ``WINDOW`` end in the order
       they open, and no single may get ``window_full``
   * - ``apply_stop_armed``
     - A stop after the apply marker, a stop while armed, and a start with the cancelled set
   * - ``apply_near_watermark``
     - 40 arms of a new energy window placed 4 to 24 ticks past the W just read, with a single every
       third cycle. Some arms are refused and some accepted with W only a few ticks short of
       ``APPLY_TIME``. Each accepted one must judge every single at or after ``APPLY_TIME`` by the new
       window
   * - ``apply_window_shrink``, ``_delayed``
     - ``WINDOW`` cut from 1024 to 1 unit and ``DELAY`` from 2000 to 1990 units. A short window ends
       behind fifteen long ones that are still open, so the next single must open its prompt and delayed
       windows (``window_full`` 0, ``delay_skip`` 0). In ``_delayed`` the single comes after every prompt
       window has ended and meets only the delayed buffer
   * - ``decay_frames``
     - Three runs at 7.3 and 31.6 half-lives of a 75 s source and 2.5 half-lives of a 110 min source
   * - ``throughput_ref_discard``, ``_all``, ``_highest`` (large)
     - The reference scan of the architecture with a memory stalling 10% of cycles, lossless, latency
   * - ``throughput_ref_*_ready`` (large)
     - The same with a memory that never stalls
   * - ``stress_all_1ns``, ``_4ns``, ``_16ns`` (large)
     - Every single qualified and every pair accepted under all pairs. Outcomes are exact, so the merge
       and sorter lose nothing, and DMA losses are checked by conservation. ``stress_all_16ns`` writes
       ``SILENT_TIMEOUT`` 1024 and asserts the decision latency at the rated load
   * - ``stress_all_4ns_seed3`` (large)
     - ``stress_all_4ns`` at sweep seed 3, where a burst on one link meets a sorter backlog and no single
       may be lost

Cover points
------------

A ``cover`` directive fails the test when its counter stays zero in every frame compared, so a scenario
cannot pass without reaching the case it exists for.

.. list-table::
   :header-rows: 1

   * - Counter
     - Scenarios
   * - ``late``
     - ``silent_midframe``, ``lagging_link``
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
     - ``stress_all_4ns``, ``stress_all_16ns``, ``dense_partners_below``

Specification rules
-------------------

These rules are checked exactly: time extension before and after the first epoch word, epoch acceptance,
order checks, malformed counts, late singles, merge order, qualification with energy ahead of pile-up,
prompt and delayed windows with inclusive edges, the three policies with the tie rule, the acceptance
table, every outcome and its precedence, ``window_full`` and ``delay_skip``, the frame of every single,
pair and heartbeat, ``range``, frame boundaries and the binding of frame settings, the apply rules of
every setting, start and stop, truncated frames, pair and frame record formats, the decay factor and the
corrected values.

The silent, DMA stall and ASIC dead ticks are checked exactly as described above (silent ticks with the
one exception given there), and so are the lagging
rule and the count of singles at a stop, in which every single at or after the stop time is ``range`` in
the last frame and those past its close point never reach the sorter.

These are checked by conservation only: list-mode records lost for the buffer, the ring or a bus error
(found plus lost equals formed). The record queue rule decides which arrivals keep their pairs by the
cycles in which the sorter takes them, which no port shows, so the model does not predict each loss.
FIFO-full and sorter stall ticks are not predicted by the model. They are compared with the
testbench's own per-cycle count, as described under busy ticks.

Readings of the specification
-----------------------------

Where the specification leaves a point open, the model takes the reading below, marked with a comment in
the code. Scenarios avoid the cases where the readings would differ, except where noted.

* A link before its first word after start may or may not be silent to the merge, so W at start is
  bracketed between the two.
* The singles of a stop that lie after the stop time but before the close point of the last frame count
  their statistics (qualified, prompts, delayeds, multiples) in the last frame.
* A single that arrives at a full prompt window buffer gets ``window_full`` even when it is paired as a
  candidate, following the order of the outcome table.
* A pulse on ``i_time_sync`` while running is only checked when local time and ``TIME_SET`` differ by
  more than the write bracket.
* Register bits outside the named fields, and ``LINK_ENABLE`` and ``ACCEPT`` bits at or above
  ``NUM_LINKS``, are not compared.
* The decision latency bound holds when the lateness of a link plus its heartbeat gap stays within
  ``LATENESS``, so the generator keeps lateness below ``LATENESS`` minus 128 ticks.
* The specification does not bound how far the published W trails the silent bound, nor how soon the
  root checks a single after its take. A single that a reviving link takes between ``LATENESS`` and
  ``LATENESS`` plus 64 ticks behind local time may therefore be late or not, and the model reports it
  as ambiguous. The band is wider when another link trails local time by more than the silent bound.
  ``link_reenable_gaps`` keeps its held words out of it.

Not checked
-----------

The order of list-mode records, which the specification leaves free, ``WR_PTR`` and ``RD_PTR`` values during a run
(they are compared only before the first run and after a change of ring layout, or where the scenario
gives them), the ``DMA idle`` bit while records may be on their way, the ``frame closing`` status bit,
the level of the interrupt output where the model leaves a status bit open, and frames still open when
the simulation ends.

The specification gives no atomic read of a ring's layout and pointers and no snapshot register. None
is needed for the layout, which changes only by software writes while the DMA is idle, and each pointer
is a single register. The host reads them one at a time as a driver would.

Of the requests that meet in one cycle, a clear of ``IRQ_STATUS`` meeting a set
(``irq_clear_meets_set``) and a stop on a frame boundary (``stop_on_boundary``) are placed. A read and a
write accepted in the same cycle is not tested, because the register master issues one access at a
time. ``ARM`` and a stop are both register writes, and the slave serves one access at a time, so they
cannot meet at the ports. The specification gives no outcome for a ``RD_PTR`` write meeting a
``WR_PTR`` update, and the two are separate registers.

Results
-------

Every row below ran on the integrated block, with the lagging, stop, record queue and busy tick rules in
place.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``dv/model/test_model.py``
     - 31 cases pass
   * - The tests of ``dv/tests.txt`` (``make test`` in ``.ci/run``, and again under ``make coverage``)
     - 124 pass, none known-failing, with 33 tests on the large build and 109 counted on the small
   * - Silent ticks, the top-level scenarios
     - 3,550 counters decided to the tick and equal to the model. 12 counters of ``lateness_long`` are
       left open by frames that W opens after local time has entered them
   * - ``full_frames_large`` (``make full-frames``)
     - Passes: four frames (three closed by W and the truncated one), 778,369 singles counted, decision
       latency 880 cycles against the bound of 1201
   * - Sorter throughput with every item a qualified single (``make test``, ``sorter``)
     - 0.979 items per cycle under ``all`` and 0.972 under ``highest`` (6,002 items in 6,131 and 6,176
       cycles)
   * - Decision latency of every single (``make test``, checker)
     - 733 to 770 cycles in ``poisson_basic_*``, 766 to 835 cycles in ``throughput_ref_*`` (842 in
       ``throughput_ref_all_table``) and 892 cycles in ``stress_all_16ns``, bound 1201
   * - Decision latency, singles the testbench asserts (``make test``)
     - Every single in ``poisson_basic_*`` and 99.8% to 100% of the singles in ``throughput_ref_*``, all
       within the bound. In ``stress_all_16ns`` 26,045 of 26,173 singles (99.5%), all within the bound.
       Elsewhere the singles under the premise, from none in ``overflow`` and the
       other ``stress_all_*`` scenarios, whose links fall silent between words, to every single in the
       short directed scenarios
   * - Decision latency behind a sorter stall (``make test``, ``stress_all_16ns``)
     - 26,034 singles, up to 892 cycles, or 815 cycles without the stall cycles. The sorter refuses the
       merge in 3,813 cycles of the run
   * - FIFO-full and sorter stall ticks against the testbench's own count (``dv/run_tests.py`` on every
       top-level scenario of ``make test``)
     - Equal in every frame of every scenario. Decided to the tick everywhere except some counters of
       ``dma_error_frame``, ``frame_ring_full`` and ``lateness_long``. ``overflow`` counts 3,720 FIFO-full
       ticks, and ``dma_backpressure_50``, ``stress_all_4ns`` and ``throughput_ref_all`` count 1,158, 3,778
       and 2,351 sorter stall ticks
   * - ``reset_first_cycle``
     - 4 bursts outstanding at the forced reset
   * - DMA bursts, the 73 scenarios of the small build (``dv/run_tests.py``)
     - 15,225 bursts placed in their rings and 15,224 timed against the 146,291 records handed to the
       DMA, 12,445 turns checked. The one burst not timed waited across a ``FLUSH_TIMEOUT`` write in
       ``regs``
   * - Interrupt level, the same scenarios
     - Decided and matched in 214,613 cycles high and 6,513,284 cycles low
   * - DMA bursts, the 11 scenarios of the large build (``dv/run_tests.py``)
     - 13,980 bursts placed against 224,910 records handed to the DMA, 11,830 turns checked, every burst
       timed. One burst of ``stress_all_4ns`` was late there (the flush after a backlog above). With
       arrival stamps ``stress_all_4ns`` passes, its 2,938 bursts placed and timed
   * - ``dma_flush_backlog``
     - Passes, 99 bursts placed and timed. Before the arrival stamps it failed on four part bursts, each
       256 cycles after the last full burst before it and 128 to 155 cycles after the bus was free
   * - ``irq_clear_meets_set``
     - Each clear takes effect 5 cycles after its write is issued. The set placed in that cycle
       (pulse 1 cycle after the write) leaves the bit set, and every earlier set is cleared after a
       one-cycle or longer rise of ``o_irq``
   * - ``stop_on_boundary``
     - All 21 stop times are seen at the ports. The run whose stop write came 4 cycles before the
       boundary stops on it, and its frame 0 (full length) and frame 1 (length 0, truncated) match
       the model
   * - The AXI4-Stream checker against a copy of the detector that drops a refused word
     - ``reset_midtraffic`` fails on ``TVALID dropped before the handshake`` on links 3, 4 and 5

Gate-level runs
---------------

``make gate`` runs the netlist of the small build, outside CI. Icarus starts every flop at X and
plays ``regs_strobe`` through a small testbench of register accesses, failing on any unknown valid,
ready, AXI4 control output or ``o_irq`` from the first edge out of reset. For traffic we set up the
scenario ``gate_singles`` (``dv/gate/gate_singles.scn``) to run through the top-level testbench and
the checker exactly as an RTL test, in Verilator with flops starting from random values. It moves
386 singles on four links into list-mode records and one truncated frame of 450,000 ticks, because
the netlist keeps the default ``FRAME_LEN_MIN`` and refuses the 20,000-tick frames of
``dv/tests/cases``. Both runs pass in ``make gate`` on the small-build netlist (539,918 cells, from ``make synth``) of
the RTL with the held ingress drops and the sorter's window fixes, before the last changes to the
sorter, the ingress port stall and the DMA arrival stamps.
The Icarus run covers 3,012 cycles and the Verilator run 24,040, in which the netlist takes 918
words and writes the same 21 list-mode records and 160 frame records as the RTL. The outputs
checked, the run times and the results are in the synthesis document (Synthesis and timing,
Gate-level simulation).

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
     - 33
     - 3189 of 3267 (97.6%)
     - 906 of 930 (97.4%)
     - ``cbd_acct_sequencer`` 90.5%, 86.2%, ``cbd_acct_timebase`` 87.5% of lines
   * - small
     - 109
     - 3222 of 3267 (98.6%)
     - 918 of 930 (98.7%)
     - ``cbd_ctrl_regs`` 94.0% of lines, ``cbd_ctrl_modes`` 94.9%, 95.8%

All 18 cover points are hit, and ``cbd_ram_macros`` is not counted because no build uses the macro
RAMs. The large build is lower in the accountant because only the throughput and stress scenarios run on
it, and none of them applies settings, arms or stops in the middle of a frame.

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
   * - known
     - A survivor listed in ``dv/mutants/waivers.tsv`` as still open, with its reason. It is reported
       and listed in the known issues, like a known-failing test
   * - not-run
     - The unit is switched off in ``dv/mutants/units.txt``, or its test fails on the unchanged tree

The run passes when every row is killed, waived, proved equivalent or known, the table holds 30 live rows
and no more than two are waived. A retired row stays in the table, so that its line is not drawn again,
and is listed with its reason in ``dv/mutants/retired.tsv``. New rows are then drawn with the same script
to keep 30. A unit is switched on only while its own tests pass. A survivor gets a new test, and its test
column is changed to name it.

A survivor that looks equivalent is proved with ``dv/mutants/prove.py <id>``. It applies the row to a copy
of the one file and has Yosys check the mutated module against the unchanged one (``equiv_make``,
``equiv_struct``, then ``equiv_simple`` and ``equiv_induct`` over three cycles), with the module's
default parameters. A proof may take up to an hour. The record module grew with the partner store to
about 14,600 cells to prove for M019, which ran past the earlier 15-minute limit under load, and
``equiv_struct`` first pairs the cells that match by structure, which leaves about 5,600. The files
read ahead of it and any register left unmatched are given in ``dv/mutants/proofs.tsv``. A register whose
reset value changed must be left unmatched, because its next state differs in the reset cycle, and the
proof then has to show that every reader masks the difference. Such a row is marked ``equivalent`` in
``dv/mutants/waivers.tsv``, and ``make mutants`` runs its proof after the test and counts the row only when
the proof passes. We first tried eqy on the whole module, but with about 3,000 partitions in
``cbd_merge_root`` it was far from done after ten minutes, while one Yosys run takes about 30 s.

Three rows survived their first run and were given new unit tests. M001 holds the DMA ring's full flag
clear for the cycle after a rewind. Inside ``cbd_dma`` that cycle never takes a record, because the error
state still blocks pushes, so the ``dma`` test drives a second ``cbd_dma_ring`` on its own through a
fill, a rewind and traffic straight after. M006 raises TREADY outside a run and is caught by ``ingress``,
which checks TREADY against reset, run and link enable on every cycle. M012 and M014 are caught by
``merge_node``, which checks the node's queues and the bound replacement against a reference model, and by
``merge_leaf``, which checks that a running leaf takes items whenever its queue has room, from the first
cycle after start.

M024 was retired when the record queue was redesigned, because its per-slot loop left the file, and M031
was drawn in its place. M019 has moved twice with the record queue. Its text now stands three times in the file, so its line
column follows the loop it was drawn on, the loss counter sweep, and the runner picks the copy nearest
that line.

Results of ``make mutants`` on the current tree, run as ``make mutants MUTANT_ARGS="-j 1 --build-jobs 3"``
(59 minutes with one mutant at a time):

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Outcome
     - Rows
   * - killed (25)
     - M001 to M004, M006 to M017, M020 to M023, M025, M026, M028, M029, M031
   * - waived (2)
     - M005 and M027, with the reasons in ``dv/mutants/waivers.tsv``
   * - equivalent (2)
     - M019 and M030, proved by ``dv/mutants/prove.py``
   * - known (1)
     - M018
   * - retired (1)
     - M024

M019 adds a loop pass at an index one past the array, whose write is dropped. M030 changes the reset value
of ``change_c_r``, which ``change_b_r`` masks in the first cycle after reset.

M031 subtracts a saturated single gap from the era in ``cbd_sorter_qual`` instead of adding it. It survives
the ``sorter`` test and is caught by ``sorter_qual``, a unit testbench of the qualification stage, which
checks the stage against the stream clock it promises the windows. Every item gives three points (the W
before it, its single or that W again, and its own W), and the testbench keeps their true times. Two points
with no gap of 2^16 units or more between them must share an era, and their clock values must differ by
their true distance when it is below 2^17 units. Two points with one to three such far gaps between them
must have different eras, because the clock no longer gives their distance. The same testbench checks the
energy and pile-up qualification, the row of the acceptance table and the delayed window start of every
single, with random stalls and a run through the 56-bit wrap. With M031 applied, a far W item followed by a
far single brings the era back to its old value 196,608 units on, and ``sorter_qual`` fails in four of its
six cases.

Note that ``sorter_qual`` checks a promise of the stage, not a result at the ports. We found no stream that
the merge can send on which M031 changes a count or a record, but we have not proved it. A single leaves the
root with its own time as W and a W item carries no single, so no item has two far gaps. Every window is
marked past at the first far gap after it opens, and a delay line entry moves out by the next item after
that gap at the latest. The era can only come back to the entry's value at that item, after a second far
gap, and the clock has then moved at least 98,303 units (two saturated gaps of 65,535 units, less the
largest ``DELAY``) past the entry's start, which is past every window. By our reading, a single carrying a W
ahead of its own time could keep a window open across two far gaps and pair it with a much later single, but
the merge never sends one.

M018 leaves ``apply_published_r`` clear after the root moves W to ``APPLY_TIME``, so the apply marker, and
every single behind it, leaves the root one decision later. The singles keep their order around the marker,
so the model sees the same counts and records. ``merge``, ``apply_energy`` and ``apply_stop_armed`` all pass
with M018 applied. The interface document bounds no cycle count from the W item at ``APPLY_TIME`` to the
marker. The stop rule does not bound it either, because it only says that a marker inserted within 8 cycles
of a stop still completes the apply. Reading the root, a close marker due at the same W can also move to the
other side of the apply marker, which the interface document allows. The root is not equivalent to its
mutant. ``dv/mutants/prove.py`` with ``apply_published_r`` and ``apply_published_nxt`` left unmatched fails
on W and on the emitted item, as a shift by one decision must. M018 therefore stays known until the
specification bounds the marker.

Continuous integration
----------------------

``.ci/run`` is what CI runs on a clean clone. It checks that the EDA tools are on the path, installs the
Python packages the model needs, runs ``make lint elab formal coverage mutants`` and the tests, and ends
with the summary line of ``dv/run_tests.py`` (``N passed, N failed``), in which every make target counts as
one check next to the tests. Each step prints its wall and processor time when it ends, so that a slow
step shows up even on a busy machine.

``make coverage`` builds every model once with line coverage, runs every test of ``dv/tests.txt`` on it
and writes each outcome to ``build/coverage/results.tsv``. The test step of ``.ci/run`` then builds and
runs every test again without coverage, so a fault that shows only in the plain build is still seen.

Lint, elab and formal use one core per task, so ``.ci/run`` starts them in the background beside the
coverage run and prints their output once they end. ``make mutants`` runs last and takes the runs of the
unchanged tree from the coverage run (``--baseline``), which tested the same sources. A test that did not
pass there leaves its rows not-run, which fails the target, and its run time there sets the time-out
of its mutants.

Within one run of ``dv/run_tests.py``, every model is built once and every test starts as soon as its
model is ready:

- Unit tests with the same top and file list differ only in their plusargs and share one build. The
  four ``formal_sim`` runs with the plain file list are the only such group today.
- The top-level scenarios share the testbench of their build, which is built before any scenario runs.
  The large testbench takes longest and starts first, then the small one, then the unit testbenches
  from the largest file list down.

In ``make mutants``, the rows that are settled by an equivalence proof run first, and each proof runs
in the worker of its row, beside the other rows. This matters because the M019 proof alone takes about
550 s.

Because the steps share the machine, a formal task and the build of a top-level testbench ahead of its
scenarios may each take an hour of wall time. One that runs longer fails, like any other time-out.

The last run on a clean clone took 61 minutes on a machine that was also running two layouts: coverage
21 minutes with lint (9), elab (11) and formal (21) beside it, mutants 13 and the tests 27. The run before,
on an idle machine, took 35 minutes. In the loaded run ten unit testbenches ran past the 900 s build
time-out of the test step, so the time-out of a unit build is now 1800 s.

Nothing is cached between runs. A clean clone starts with no build folders, so every model is built and
every proof is run from the sources of the run.

The runner prints the wall and processor time of every build, and ``build/coverage/results.tsv`` keeps
them with the outcome of every test. The heaviest builds of ``make coverage`` on the current tree, on a
machine with a load of about 40, were these:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Build (with coverage)
     - Processor time
     - Wall time
   * - Top-level testbench, large build
     - 1,930 s
     - 1,574 s
   * - Top-level testbench, small build
     - 337 s
     - 623 s
   * - ``tb_cbd_sorter``
     - 330 s
     - 615 s
   * - ``tb_cbd_merge``
     - 167 s
     - 334 s
   * - ``tb_cbd_conservation``, its two file lists
     - 145 s and 148 s
     - 278 s and 288 s
   * - The other 14 unit testbenches together
     - 762 s
     -
   * - The runs of the 64 tests whose model was built
     - 416 s
     -

The large testbench was stopped in that run at the 1800 s limit it still had, so its row comes from a
build of its own with two jobs on the same machine.

In the same CI run, ``make mutants`` used 4,999 s of processor time over its 30 rows. The M019 row, its
``sorter`` build and test and then its proof, used 863 s of it and set the wall time of the step
(1,532 s), so a row with a proof behind it must start first.
