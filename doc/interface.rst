Chimbote-DAQ interface specification
====================================

Chimbote-DAQ is a coincidence front end for a time-of-flight PET scanner. Singles arrive from up to 32
detector modules on AXI4-Stream links. The block merges them into one stream in time order, pairs them into
prompt and delayed coincidences, writes the pairs to a list-mode ring in host memory, and writes one set of
frame records per frame to a second ring. Every single that enters the block is counted under exactly one
outcome in exactly one frame, and each frame record also carries busy ticks per stage.

This document gives everything that can be seen at the ports and registers. A reference model and the tests
are written from it without the RTL.

Builds
------

The top module ``cbd_top`` has three build parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
     - Formal build
   * - ``NUM_LINKS`` (power of two)
     - 32
     - 8
     - 4
   * - ``WINDOW_DEPTH`` (prompt and delayed window entries)
     - 32
     - 16
     - 4
   * - ``DELAY_DEPTH`` (delay line entries)
     - 128
     - 64
     - 8
   * - Rated singles
     - 256 Mcps
     - 64 Mcps
     -

The file lists are ``rtl/cbd_large.f`` and ``rtl/cbd_small.f``. ``AXIL_ADDR_W`` (default 16) sets the register
address width. ``FRAME_LEN_MIN`` (default 450,000 ticks, which is 1 ms) is the shortest frame length that
arming and start accept. The product builds keep the default. The top-level testbench lowers it to 20,000
ticks so that a simulation of a few hundred thousand cycles closes several frames.

Clock, reset and time
---------------------

The block has one clock ``i_clk`` (450 MHz) and one synchronous active-low reset ``i_rst_n``. A tick is one
cycle of ``i_clk``. The local time base counts ticks in 49 bits. Every time in the block, on the links and in
the records is a 56-bit count of time units of 1/128 tick, so a time unit is about 17.4 ps and the time base
in units is the tick count followed by seven zero bits.

All time compares are modular. Time a is earlier than time b when the 56-bit difference a - b has its top bit
set. This is exact while every live time lies within 2^55 units (about 7 days) of the others, so the 56-bit
wrap is an ordinary case. Tick values (49 bits) compare the same way with a 49-bit difference.

Reset clears every register to its reset value, stops acquisition and empties every buffer. While
``i_rst_n`` is low no port accepts a transfer: ``o_link_tready``, ``o_axil_awready``, ``o_axil_wready``,
``o_axil_arready`` and ``o_axi_bready`` are low, and ``o_axil_bvalid``, ``o_axil_rvalid``,
``o_axi_awvalid`` and ``o_axi_wvalid`` are low. The first cycle after reset ends, the register slave can
accept an access. The block has one reset for its single clock domain, so no part of it can be reset alone.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_link_tvalid``
     - in
     - ``NUM_LINKS``
     - Link word valid, one bit per link
   * - ``o_link_tready``
     - out
     - ``NUM_LINKS``
     - Link ready. High while acquisition runs and the link is enabled, apart from single cycles for
       held drops (see ingress rules)
   * - ``i_link_tdata``
     - in
     - ``NUM_LINKS`` x 64
     - Link word
   * - ``i_time_sync``
     - in
     - 1
     - Time synchronisation pulse, one cycle, synchronous to ``i_clk``
   * - ``i_axil_*`` / ``o_axil_*``
     - 
     - 
     - AXI4-Lite slave: AW (``awvalid``, ``awready``, ``awaddr``), W (``wvalid``, ``wready``,
       ``wdata`` 32, ``wstrb`` 4), B (``bvalid``, ``bready``, ``bresp``), AR (``arvalid``, ``arready``,
       ``araddr``), R (``rvalid``, ``rready``, ``rdata`` 32, ``rresp``)
   * - ``o_axi_aw*``
     - out
     - 
     - AXI4 write address: ``awvalid``, ``awid`` (4, always 0), ``awaddr`` (64), ``awlen`` (8),
       ``awsize`` (3, always 4), ``awburst`` (2, always INCR), ``awcache`` (4, always 0011),
       ``awprot`` (3, always 0), with ``i_axi_awready``
   * - ``o_axi_w*``
     - out
     - 
     - AXI4 write data: ``wvalid``, ``wdata`` (128), ``wstrb`` (16, all ones), ``wlast``, with
       ``i_axi_wready``
   * - ``i_axi_b*``
     - in
     - 
     - AXI4 write response: ``bvalid``, ``bid`` (4), ``bresp`` (2), with ``o_axi_bready``
   * - ``o_irq``
     - out
     - 1
     - Interrupt, the OR of the enabled bits of ``IRQ_STATUS``

The block has no read channels on its AXI4 master.

Link words
----------

Each link carries 64-bit words, one per TVALID and TREADY cycle. Bits [63:62] give the kind of word.

.. list-table::
   :header-rows: 1

   * - [63:62]
     - Word
     - Fields
   * - 00
     - single
     - [61] pile-up flag, [60:50] crystal index, [49:40] energy, [39:0] time bits 39:0
   * - 01
     - epoch
     - [15:0] time bits 55:40. Bits [61:16] must be zero
   * - 10
     - heartbeat
     - [61:40] ASIC dead ticks since the previous heartbeat, [39:0] time bits 39:0
   * - 11
     - reserved
     - Discarded and counted as malformed

The link index is the module index, so a single's module is the link it arrived on.

The link contract
~~~~~~~~~~~~~~~~~

A link sends its words in non-decreasing time. A heartbeat at time h promises that no later single from that
link is earlier than h (a single at exactly h may still follow). The ASIC sends an epoch word before the first
word after its 40-bit time wraps. The heartbeat lateness bound ``LATENESS`` (register, ticks) is the largest
lag of a link's words behind the local time base, so no word from a healthy link is earlier than local time
minus ``LATENESS`` when it arrives. A link that revives after silence obeys the same bound. A link may stamp
its words ahead of local time, but the lead adds to the FIFO budget below. The block does not rely on the
contract for safety. A link that breaks it loses its own singles (as ``order`` or ``late``) and holds W for
the others only until it is silent or lagging (see below).

Ingress rules
~~~~~~~~~~~~~

``o_link_tready`` is high whenever acquisition runs and the link is enabled, except for single cycles in
which a link that sends in every cycle must make room for a held drop (see start and stop). Outside a run,
during reset and while a link is disabled, TREADY is low, so a word offered then is not taken and is
counted nowhere. The detector holds it, and the ingress takes it in the first cycle TREADY is
high again, like any other word. Its time is extended against local time of that cycle, so a word held
across a stop or a reset is usually counted as ``late``, ``order`` or ``range``.

Until a link's first epoch word after start, the 40-bit time of each word is extended to the 56-bit value
nearest the local time base. From the first epoch word on, it is extended with the link's epoch register.

An epoch word e is accepted when the interval of times it names lies within 2^38 units of local time: e
equals the epoch (bits 55:40) of local time, or e is one above it and the low 40 bits of local time are at
least 2^40 - 2^38, or e is one below it and the low 40 bits of local time are below 2^38. Any other epoch
word, an epoch word with a nonzero bit in [61:16], and a reserved word are malformed.

A single or heartbeat whose extended time is earlier than the time of the link's previous accepted single
or heartbeat is an order error. The single is dropped with outcome ``order``. The heartbeat is dropped and
counted as malformed. A word at exactly the previous time is in order.

A single or heartbeat 2^31 units (2^24 ticks, about 37 ms) or more ahead of local time in the cycle it is
taken is an order error too, and it never becomes the previous accepted time. Such a word would otherwise
wait in its merge leaf and hold back its link, and the usual source is a word held by the detector across a
stop and a time reload. Its own time can't be trusted, so the single is counted ``order`` as if it were
stamped at local time 3 cycles after the take, in the frame that holds that time or in the nearest open
frame when that frame is not open. For example, with local time at tick 10,000,000, a single stamped at tick 30,000,000 is dropped, and the link's
next single at tick 9,999,900 is checked against the single accepted before the far one.

Each link has a 64-entry FIFO. A single that finds it full is dropped with outcome ``overflow``. Epoch
and heartbeat words are never dropped for a full FIFO.

Malformed words are counted per link in ``MALFORMED[n]``. They do not count under any outcome.

ASIC dead ticks of every accepted heartbeat are added to the link's dead-tick counter in the frame of the
heartbeat's own time.

Silence
~~~~~~~

A link is declared silent when no accepted word has arrived for ``SILENT_TIMEOUT`` cycles and its FIFO is
empty. Words rejected as malformed or out of order do not restart the timer. An accepted epoch word restarts
the timer only once the link has a bound (see lagging links), because a link that has sent no single or
heartbeat since start would otherwise hold W at ``FRAME_START`` with epoch words alone. A disabled link, and
every link once acquisition stops, is declared silent as soon as its FIFO is empty. The next word that
restarts the timer revives the link. While a link is silent its leaf in the merge offers local time minus
``LATENESS`` minus 8 ticks as its bound (the silent bound). The 8 ticks cover the cycles between taking a reviving word and checking its
order. A single that a revived link sends earlier than what the merge has already released is counted
``late``.

Lagging links
~~~~~~~~~~~~~

A link that keeps sending in order but falls behind local time would hold W for every link, because each
word it sends restarts its silence timer. Such a link is made lagging, which costs only its own singles.

The bound of a link is the time of its latest single or heartbeat accepted in order since start. The bound
is behind in a cycle when it is earlier than local time minus ``LATENESS`` in that cycle, that is when
bound / 128 < local time - ``LATENESS`` in ticks (modular). The rules are:

* A link becomes lagging once its bound has been behind in ``SILENT_TIMEOUT`` consecutive cycles in which
  the link was not silent.
* It stops lagging when it accepts in order a single or heartbeat whose time is no earlier than local time
  minus ``LATENESS`` in the cycle the word was taken. Start, stop, disabling the link and silence also end
  it.
* A link that has accepted no single or heartbeat since start never lags.
* Epoch and malformed words, and words that fail the order check, change neither the bound nor the state.

The RTL follows these port events and register values within 8 cycles. Every word accepted in order still
restarts the silence timer, so a lagging link is usually not silent. A silent link is never lagging, and
after a revival its count of behind cycles starts again from zero. For example, a link revived by an epoch
word keeps its old bound, which is behind, but it lags only if no timely single or heartbeat follows within
``SILENT_TIMEOUT`` cycles.

While a link is lagging, its leaf offers the silent bound whenever the leaf itself holds no word of that
link, as a silent leaf does. Unlike silence, this does not wait for the link FIFO to empty, so the bound
can pass a single that is still in the FIFO. The link's words are still taken and checked as usual. Its
singles that reach the merge at or above the published W are released, and those below it, including
one that the silent bound passed, are counted ``late`` in the frame of their own time. No single is lost
or released out of order by this, because the leaf judges every single against W when it takes it and
the root counts a single below W as ``late``. A word that ends lagging is never passed, because lagging
ends within 8 cycles of the take and the silent bound stays 8 ticks below local time minus ``LATENESS``.
While the other links keep W within ``LATENESS`` + 8 ticks of local time, a link that lags by more than
that has all of its singles counted ``late``.

Lagging does not add silent ticks. A lagging link counts silent ticks by the rule of busy ticks, and its
losses show as its late singles.

As an example, take ``LATENESS`` 1024 and ``SILENT_TIMEOUT`` 4096. A link whose clock has stopped sends a
heartbeat with the same time h every 1,000 cycles. Its bound falls behind once local time passes h / 128 +
1024 ticks, and 4096 cycles later the link lags. From then on W follows the other links and the silent
bound (local time minus 1032 ticks), and their singles are released as before.

FIFO budget
~~~~~~~~~~~

While one link holds W, the healthy links must keep every word they send. A link that stops advancing
holds W for up to ``LATENESS`` + ``SILENT_TIMEOUT`` + 8 cycles before it lags, and a link that goes quiet
holds it for up to the same time before it is silent. Each link can keep 72 words (64 in its FIFO, 3 in
its ingress, 4 in its leaf and 1 in the merge tree), and heartbeats take entries as singles do. The ingress
keeps one single in its holding register and two words in its output queue, and the link's queue in the
first node of the tree holds at least one more. The settings must keep the words a link sends in that time
well below 72 at its highest rate, because a single that finds the FIFO and the holding register full is
lost as ``overflow``.

As an example, take the rated 8 Mcps per link (0.0178 singles per cycle) with a heartbeat every 64 ticks
(0.0156 per cycle), and healthy words that arrive at their own time. The reset values (``LATENESS`` 1024,
``SILENT_TIMEOUT`` 256) hold W for at most 1288 cycles, in which a link sends 22.9 singles and 20.1
heartbeats on average, 43 words in all. Filling the 72 entries then takes 52 singles, 6.1 standard
deviations above the mean, so the reset values meet the budget at the rated load. A longer timeout does
not. With ``SILENT_TIMEOUT`` at 1024 a link sends 68.7 words on average and overflows in about one case in
three, and at 4096 it sends 171.

Words stamped ahead of local time stay in the link until local time has passed them by more than 6 ticks
(see merge order and the watermark). A link whose words lead local time by A ticks therefore keeps each of
them up to A + 7 cycles longer, and the budget must add that time to the wait. At the rated load and the
reset values, a lead of 100 ticks gives 1,395 cycles and 46.6 words on average, and filling the 72 entries
takes 51 singles, 5.3 standard deviations above the mean. A lead of 500 ticks gives 1,795 cycles and 60.0
words, filling the entries takes 44 singles, 2.1 standard deviations above the mean, and a link then
overflows in about one case in 40. With no link holding W, a lead of 1,000 ticks keeps 33.6 words on
average.

A short ``SILENT_TIMEOUT`` asks more of the detectors. A link that sends no word for ``SILENT_TIMEOUT``
cycles counts as silent until its next word revives it. If its last words are still waiting in its FIFO
once its bound has fallen behind, it lags instead and can lose them as ``late``. Each detector should
therefore send a heartbeat more often than every ``SILENT_TIMEOUT`` cycles, counted at the port. Words
whose lag behind local time varies arrive less evenly than they were stamped. For example, heartbeats
every 64 ticks with lags anywhere from 0 to 896 ticks can arrive 960 cycles apart, which needs
``SILENT_TIMEOUT`` above 960.

Merge order and the watermark
-----------------------------

Singles leave the merge in (time, link index) order. The watermark W is the greatest key below which every
link has proved that nothing more can come, and it never decreases. At start W is ``FRAME_START``. A single
is released once W has passed it. A single whose key is below the W that the merge has already published is
counted under outcome ``late`` in the frame of its own time and never released, so late singles are never
reordered into the stream.

A silent or lagging link offers the silent bound, so W stays finite and follows local time when links
pause or fall behind.

W is also held behind local time. The merge never raises W to L - 6 ticks or beyond, where L is the local time
of the cycle in which it decides, however far ahead of local time the links stamp their words. Singles and
bounds at or below W, and late singles, are never held. The merge therefore releases a single, inserts an
apply marker and closes a frame only once local time has passed its time by more than 6 ticks. For example,
with every link sending heartbeats 500 ticks ahead of local time, a single stamped at tick 20,100 is not
released before local time reaches tick 20,107, and W then stays at that single's time until the merge
releases the next item. The hold ends once a stop has set the last frame (see start and stop). The silent
bound lies at least 8 ticks behind local time, so the hold never holds it back.

A single that is 2^30 units (about 18 ms) or more ahead of W waits in its leaf until W comes within that
distance. Because of the hold, this applies to every single stamped that far ahead of local time. Its
link then holds back the rest of its words, and its FIFO can overflow.

At a stop, each link's leaf signals the end of its stream once the link's FIFO and the leaf are empty. The
end of a stream sorts after every key and carries the stop bound, which is the stop time plus the close
delay plus one time unit. A single waiting in its leaf for being too far ahead stops waiting once the last
frame is set, and the merge counts it by its own time, which gives ``range`` in the last frame. This
relies on such a single lying after the stop time, which holds by a wide margin. The single is at least
2^23 ticks ahead of W, and W trails local time by at most ``LATENESS`` + ``SILENT_TIMEOUT`` + 8 ticks
(1,114,118 ticks at the largest register values) plus the time the merge and the sorter take to work off
a backlog. When every stream has ended, the root raises W to the stop bound and the last frame closes, so
the merge holds nothing when the run ends.

Release bound
~~~~~~~~~~~~~

With no link silent and every link that is not lagging keeping its words within ``LATENESS`` of local
time, a single reaches its decision (both windows resolved and its outcome counted) within ``LATENESS`` +
``DELAY`` + 64 cycles of arriving at its link port, where ``DELAY`` is taken in ticks. For a single stamped
ahead of local time the bound counts from the cycle in which local time reaches its stamp, when that comes
after its arrival. A quiet link that is not yet silent holds W at its last bound, so singles of other links
wait for it and the bound does not apply to them. The merge releases a single within the number of cycles
given in the architecture document once W has passed it.

Coincidence rules
-----------------

Qualification
~~~~~~~~~~~~~

A single is qualified when ``ENERGY_LOW`` <= energy <= ``ENERGY_HIGH`` and, if ``PILEUP`` is set to
reject, its pile-up bit is clear. A single outside the energy window gets outcome ``energy`` even when it
is also flagged for pile-up. A qualified single that is only flagged gets outcome ``pileup``.

Prompt windows
~~~~~~~~~~~~~~

Every qualified single s opens its own prompt window. Its candidates are the later qualified singles x, in
stream order, with x.time - s.time <= ``WINDOW`` (the edge is inclusive, so a single exactly ``WINDOW``
units later is a candidate and one a unit further is not). Every pair within ``WINDOW`` is therefore
examined in exactly one window, the window of its earlier single. With a 4 ns window and singles a at 0,
b at 3 ns and c at 6 ns, a's window holds b and b's window holds c, so both a-b and b-c are examined.

The prompt window buffer holds ``WINDOW_DEPTH`` open windows. A qualified single arriving when every entry
holds a window that is still open gets outcome ``window_full``. It is still a candidate of the open windows,
and it opens none.

The outcome of a single that opened a window is decided once its own window and every window opened
before it have ended. The sorter keeps up to twice ``WINDOW_DEPTH`` such singles. A qualified single
arriving when the windows opened since the oldest window still open, that one included, number twice
``WINDOW_DEPTH`` also gets outcome ``window_full``. Windows of one ``WINDOW`` end in the order they open,
so this can happen only after ``WINDOW`` decreases, when short windows end behind a long one.

Both limits count the windows that are open at the single's own time. A window that ends before that time
is not counted, even while the sorter is still closing it. The sorter then holds the single and the items
behind it until the close is done (sorter stall ticks).

A window with k candidates is resolved by the multiples policy.

.. list-table::
   :header-rows: 1

   * - k
     - ``discard``
     - ``highest``
     - ``all``
   * - 0
     - no pair
     - no pair
     - no pair
   * - 1
     - the pair is checked
     - the pair is checked
     - the pair is checked
   * - 2 or more (a multiple window)
     - no pair
     - the pair with the highest-energy candidate is checked, and a tie goes to the earlier candidate
     - every (s, candidate) pair is checked

A checked pair of modules a and b is accepted when bit max(a, b) of ``ACCEPT[min(a, b)]`` is set, and
otherwise rejected for geometry. Each accepted pair becomes a prompt record.

Outcome of a single
~~~~~~~~~~~~~~~~~~~

Every single that enters the block gets exactly one outcome in exactly one frame.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rule
   * - ``overflow``
     - dropped at a full link FIFO
   * - ``order``
     - earlier than its link's previous accepted word
   * - ``late``
     - below the watermark already published by the merge
   * - ``energy``
     - outside the energy window
   * - ``pileup``
     - flagged for pile-up while pile-up is rejected, inside the energy window
   * - ``window_full``
     - qualified, arrived at a prompt window buffer full of open windows or holding twice ``WINDOW_DEPTH``
       undecided singles
   * - ``paired``
     - in at least one accepted prompt pair, as either member
   * - ``geometry``
     - not paired, in at least one checked prompt pair
   * - ``multiple``
     - neither of the above, and in a multiple prompt window as opener or candidate
   * - ``unpaired``
     - none of the above
   * - ``range``
     - replaces the outcome above when the single's frame is not open when it is counted

Delayed coincidences do not affect outcomes.

Delayed windows
~~~~~~~~~~~~~~~

Every qualified single d also enters the delay line, carrying the ``WINDOW`` and ``DELAY`` that were active
when it entered. When the live stream reaches d.time + ``DELAY``, d opens a delayed window whose candidates
are the later live qualified singles x with d.time + ``DELAY`` <= x.time <= d.time + ``DELAY`` +
``WINDOW``. The delayed window is resolved by the same multiples policy and table, and each accepted pair
becomes a delayed record. ``DELAY`` must exceed ``WINDOW``, so no pair is both prompt and delayed.

A single gets no delayed window, and is counted once under ``delay_skip`` for its module in its own frame,
when the delay line is full, when its delayed window would open before the previous one (possible only after
``DELAY`` decreases), or when the delayed window buffer is full of open windows when it is due.

Records
~~~~~~~

Under ``all``, a pair is formed as soon as its later single arrives, so one arrival forms all of its prompt
and delayed pairs in the same cycle. Under ``discard`` and ``highest``, the pair is formed when the window is
resolved. Windows are resolved in no set order once W has passed them, so records formed at closes need not
follow the order of their window ends. The sorter sends one pair record per cycle towards the list-mode ring
and never waits for the host.

Pairs formed at arrival wait in the sorter's record queue, which arrivals may fill up to 58 pairs (the arrival
limit). In every cycle in which the queue holds a pair, one pair leaves it. The pairs of one arrival are then
kept together if, added to the pairs the queue still holds, they make 58 or fewer. Otherwise every pair of
that arrival is lost and counted under ``lost_buffer`` in the frame of its own earlier single. The limit
holds however long a pair waits, also after the window of its earlier single has closed.

Pairs formed at a window close are never lost. A close that can form a record (``discard`` or ``highest``)
issues only while the queue holds fewer pairs than the arrival limit, and its record enters the queue two
cycles after the close issues. A close record counts towards the pairs held from the cycle it enters the
queue, ahead of an arrival in the same cycle. Closes under ``all`` form no records and never wait for room in
the queue. Close records and arrival pairs share the queue only after an apply that changes the policy, while
windows opened under the old policy close. An arrival can then be kept against a level that does not yet
include up to six close records on their way in, so the queue can hold up to six pairs more than the arrival
limit.

Cycles are counted where the sorter pairs the singles. The sorter takes at most one stream item per cycle,
so a single that comes k items after another arrives at least k cycles after it. If the queue holds L pairs
after an arrival, the next arrival d cycles later finds max(L - d, 0) pairs held. No pair is lost while
every arrival forms at most 58 pairs and comes at least as many cycles after the previous pair-forming
arrival as that one formed pairs. For example, arrivals with 10 pairs every 10 cycles lose nothing.
Arrivals with 10 pairs every 8 cycles find 0, 2, 4 and so on up to 48 pairs held, so the first 25 are
kept. The 26th finds 50 pairs held and is lost, and from then on every fifth arrival is lost.

Statistics count pairs, not records: every accepted pair counts, whether its record is written or lost.

Frames
------

Frame boundaries are tick-aligned. Frame 0 starts at ``FRAME_START``, and B(j+1) = B(j) + L(j), where L(j)
is the frame length bound to frame j, from 450,000 ticks (1 ms) to 2^40 - 2^23 ticks. Every counter is 40
bits, so none can wrap within a frame.

Every single, and every lost single, is counted in the frame of its own timestamp, never by its arrival at
the block. A pair counts in the frame of its earlier single. ASIC dead ticks count in the frame of the
heartbeat's time. Busy ticks (FIFO-full, silent, sorter stall and DMA stall) count in the frame that
contains the local time of their cycle, as set out under busy ticks below.

Two frames are open at a time. Frames 0 and 1 are open from the first cycle after the start takes effect,
in which TREADY of the enabled links rises, so a word taken in that cycle is counted like any later one,
and so is a busy tick of a run with no link enabled. Frame k closes in two steps. When W passes
B(k+1) + the close delay (32767 + 1024 + 1 time units, which is the largest ``DELAY`` plus the largest
``WINDOW``), frame k stops taking events. Any later event whose time lies in frame k or earlier (stale), or at
or after B(k+2) (ahead), is counted under ``range`` in the nearest open frame. When everything before the
close has been counted, the frame's counters are read, cleared, and written as frame records, and only then
does frame k+2 open. If W jumps over several frames, each closes in turn and gets its own records. The merge
holds back every single at or after B(k+2) until frame k+2 is open.

Frame settings (frame length, ``T_REF`` and R) are bound to frame j when B(j) is computed, from the newest
set whose ``APPLY_TIME`` is at or before B(j). An arm whose ``APPLY_TIME`` is at or before B(k+1) while W is
still before B(k+1) rebinds frame k+1.

Per-module counters
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Counter
     - Unit
   * - 0 to 10
     - outcomes ``overflow``, ``order``, ``late``, ``energy``, ``pileup``, ``paired``, ``geometry``,
       ``multiple``, ``unpaired``, ``window_full``, ``range``
     - singles
   * - 11
     - ``delay_skip``, delayed windows skipped
     - singles
   * - 12
     - ASIC dead ticks
     - ticks
   * - 13
     - FIFO-full ticks (cycles the link FIFO is full)
     - ticks
   * - 14
     - silent ticks (cycles the link is silent)
     - ticks
   * - 16
     - qualified singles (after the stop time, a ``range`` single up to the close point of the last
       frame counts here when it qualifies, and one past the close point does not)
     - singles
   * - 17
     - prompts, accepted prompt pairs (once per module of the pair, once for a same-module pair)
     - pairs
   * - 18
     - delayeds, accepted delayed pairs (counted the same way)
     - pairs
   * - 19
     - multiples, multiple prompt windows by the opener's module
     - windows

Items 0 to 10 of all modules add up to the number of singles that arrived in the frame, by their own time
(a single counted as ``range`` is in the nearest open frame instead).

Global counters
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Counter
   * - 0
     - sorter stall ticks: cycles the merge offers an item and the sorter cannot take it
   * - 1
     - DMA stall ticks: cycles with ``o_axi_awvalid`` or ``o_axi_wvalid`` high and its ready low
   * - 2
     - list-mode records lost for a full buffer (record queue or DMA buffer)
   * - 3
     - list-mode records lost for a full ring
   * - 4
     - records lost after a bus error, list-mode and frame records alike

Busy ticks
~~~~~~~~~~

A busy tick is one cycle, and it is filed under the local time of that cycle with no offset. The local
time L(c) of cycle c is the value of the time base in that cycle. It is 0 in the first cycle in which
``i_rst_n`` is sampled high, goes up by one every cycle, and a pulse on ``i_time_sync`` in cycle c while
acquisition is stopped makes L(c + 1) equal to ``TIME_SET``. A busy tick of cycle c counts in the frame
that contains L(c).

Only the cycles of a run count, from the first cycle after the start takes effect (the cycle in which
TREADY of the enabled links rises) to the cycle before the stop cycle (the first cycle in which the stop
holds TREADY low).
A cycle whose local time is before ``FRAME_START`` or at or after the stop time counts nowhere. A tick
also counts nowhere when its frame is not open in its own cycle. That happens only when W lags the local
time by more than the length of the frame before it, so that the frame has not opened yet. A frame never
closes while local time is still inside it, because W stays behind local time.

.. list-table::
   :header-rows: 1

   * - Counter
     - Cycle c is a busy tick when
     - Decided by the ports
   * - silent ticks (item 14)
     - the link is silent in c by the rule below
     - yes
   * - FIFO-full ticks (item 13)
     - the link FIFO holds 64 words at the start of c (a word written in c counts from c + 1)
     - no
   * - sorter stall ticks (global item 0)
     - the merge offers an item to the sorter in c and the sorter does not take it
     - no
   * - DMA stall ticks (global item 1)
     - ``o_axi_awvalid`` is high and ``i_axi_awready`` low in c, or ``o_axi_wvalid`` is high and
       ``i_axi_wready`` low in c
     - yes

FIFO-full and sorter stall ticks depend on how fast the merge and the sorter drain, which no port shows.
A testbench checks them against its own count of the cycles that meet the rule above, taken from the
FIFO occupancy and the merge to sorter handshake and filed by the same local time.

The silent ticks of a link follow its port alone. The reference cycle of cycle c is the latest cycle
before c in which the link took a word that restarts its silence timer (see silence), or the first cycle
of the run if there is none. The link is silent in cycle c of a run when any of these holds:

- the link is disabled in c, so its TREADY is low,
- c is more than ``SILENT_TIMEOUT`` cycles after the reference cycle,
- the link was disabled in some cycle from the reference cycle to c.

For example, with ``SILENT_TIMEOUT`` at 1024 and words that restart the timer taken in cycles 5000 and
9000 and none between, cycles 6025 to 9000 are silent, which is 2976 ticks. The cycle that takes the
reviving word is silent and the cycle after it is not. A link disabled from cycle 20000 to 29999 whose
next such word is taken in cycle 31000 is silent in cycles 20000 to 31000. The ``SILENT_TIMEOUT`` that
decides cycle c is the value in force in cycle c - 1.

The count does not wait for the link FIFO to empty, unlike the silence that the merge acts on. The two
start in the same cycle, the reference cycle plus ``SILENT_TIMEOUT`` + 1, when the FIFO is empty by then.
A link whose last singles wait in its FIFO for the watermark still counts from that cycle.

ASIC dead ticks (item 12) are not counted per cycle. Each accepted heartbeat adds its dead-tick field to
its link counter in the frame that contains the heartbeat's own time. When that frame is not open as the
heartbeat is checked, a few cycles after it is taken, the dead ticks go to the nearest open frame, as a
``range`` single would.

Decay correction
~~~~~~~~~~~~~~~~

Each frame carries a decay factor F = 2^x1 x g(x2) with x1 = (B(k) - ``T_REF``) x R and x2 = (frame end -
B(k)) x R, where R is the reciprocal of the half-life in half-lives per tick, and g(x) = x ln2 / (1 -
2^-x) with g(0) = 1. A truncated frame ends at its actual end. F is given as a 32-bit mantissa and an
exponent, F = ``FACTOR_MANT`` x 2^``FACTOR_EXP``. The corrected value of a statistic is its raw count
times F, given as the 72-bit product raw x ``FACTOR_MANT``, so the corrected value is that product times
2^``FACTOR_EXP``. Its relative error against float64 is below 2^-22 for frames starting 0 to 32 half-lives
after ``T_REF``. The decay corrector document gives the register format of R and the error budget.

Record formats
--------------

Every record is 16 bytes, one 128-bit beat, with its kind in bits [127:124]. Reserved bits are zero.

Pair record
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [127:124]
     - kind: 1 prompt, 2 delayed
   * - [123:120]
     - zero
   * - [119]
     - multiple: the pair came from a window with two or more candidates. Under ``all`` a record is
       formed as its candidate arrives, so the bit is set when an earlier candidate of the same window
       was already there, and the window's first pair has it clear
   * - [118:109]
     - energy of b
   * - [108:99]
     - energy of a
   * - [98:94]
     - module of b
   * - [93:89]
     - module of a
   * - [88:78]
     - crystal of b
   * - [77:67]
     - crystal of a
   * - [66:56]
     - offset: b.time - a.time for a prompt pair, b.time - a.time - ``DELAY`` for a delayed pair
   * - [55:0]
     - time of a

Single a is the earlier single of the pair, the opener of the window. Records leave in the order they are
formed, which is not time order.

Frame records
~~~~~~~~~~~~~

Each closed frame writes, in this order: one header, one times record, for every module from 0 to
``NUM_LINKS`` - 1 its items 0 to 14 and 16 to 19 (19 records), the five global counters, and one trailer.
That is 616 records per frame in the large build and 160 in the small build.

.. list-table::
   :header-rows: 1

   * - Record
     - Bits
     - Field
   * - header (kind 8)
     - [123:92]
     - frame records lost since the previous header of this run was written (0 in the first header of a run)
   * -
     - [84]
     - truncated: the frame ended at a stop
   * -
     - [83:52]
     - frame index
   * -
     - [48:0]
     - B(k), ticks
   * - times (kind 9)
     - [79:72]
     - ``FACTOR_EXP``, signed
   * -
     - [71:40]
     - ``FACTOR_MANT``
   * -
     - [39:0]
     - frame length in ticks (the actual length of a truncated frame)
   * - module counter (kind A)
     - [123:119]
     - module
   * -
     - [118:114]
     - item (table of per-module counters)
   * -
     - [111:40]
     - corrected value for items 16 to 19, zero for the others
   * -
     - [39:0]
     - raw count
   * - global counter (kind B)
     - [118:114]
     - item (table of global counters), module field zero
   * -
     - [39:0]
     - raw count
   * - trailer (kind C)
     - [123:92]
     - frame index
   * -
     - [91:76]
     - number of records of this frame handed to the DMA, header and trailer included (a later bus
       error does not lower it)

The frame record builder never waits for the host. When the frame ring or its buffer is full, that record
and the rest of the frame's records are dropped, counted in ``FRAME_RECORDS_LOST``, and reported in the next
header. A frame that lost records this way is not counted in ``FRAMES_WRITTEN`` and does not set
``IRQ_STATUS`` frame written.

Host rings
----------

Each ring is an array of ``SIZE`` 16-byte slots starting at ``BASE`` (16-byte aligned) in host memory.
Hardware writes records at the write pointer ``WR_PTR`` and software reads from ``RD_PTR``, both in
records. The ring is empty when they are equal. The block keeps one slot free, so a ring holds at most
``SIZE`` - 1 records. A record is taken only if a slot is free for it, counting the records already buffered
and in flight, so a record is never written over an unread slot. A list-mode record that finds the ring full
is dropped and counted under ``lost_ring`` in its frame.

Records are written in bursts of up to 16 beats. A burst never crosses a 4 KB boundary or the end of the ring.
A burst is issued when 16 records of a ring are waiting or when the oldest waiting record has waited
``FLUSH_TIMEOUT`` cycles. A burst that reaches a 4 KB boundary or the end of the ring cannot grow, and it is
issued as soon as all of its records are waiting. After the bus has stalled for 65,536 cycles or more, a
record left behind a full burst can be flushed up to ``FLUSH_TIMEOUT`` cycles late. When both rings have a
burst ready they take turns. Up to four bursts can be outstanding. ``WR_PTR`` advances past a burst only when
its response returns OKAY, and responses return in order because every burst uses ID 0. Software may read
slots up to ``WR_PTR`` and then write ``RD_PTR``.

An error response (``bresp`` other than OKAY) stops the DMA. A burst can still be issued in the cycle after
the error response, and ``WR_PTR`` does not cover it, so its records count under ``lost_bus`` too. ``WR_PTR``
stays at the start of the failed burst, every record after it (in later bursts, buffered, or arriving while
stopped) is dropped and counted under ``lost_bus`` in the frame that contains the local time,
``STATUS.DMA_ERROR`` and ``IRQ_STATUS.DMA_ERROR`` are set, and the DMA waits until software writes
``COMMAND.DMA_ERROR_CLEAR``. It then continues at ``WR_PTR``. Frame records dropped this way count under
``lost_bus`` only, not in ``FRAME_RECORDS_LOST`` or a header. Records lost after the stop time are counted in
no frame. ``STATUS`` DMA idle reads 1 during the error once no burst is outstanding and no record is waiting.

Registers
---------

Registers are 32 bits wide at byte addresses. Address bits [1:0] are ignored, and every address at 0x1000
or above is unmapped. Bits outside a register's fields are ignored on write and read as zero. Partial
writes with ``wstrb`` other than all ones get SLVERR and change nothing. An unmapped address, a write to a
read-only register, and each refused write below get SLVERR and change nothing. Refused writes include
``SILENT_TIMEOUT`` below 64, ``LM_SIZE`` or ``FR_SIZE`` from 1 to 15 (0 turns the ring off), and a
``COMMAND`` write with more than one of bits [2:0] set. A ``COMMAND`` write with none of them set is
accepted and does nothing. Every record for a ring that is off is lost as for a full ring, under
``lost_ring`` for list-mode records and in ``FRAME_RECORDS_LOST`` for frame records, whose frame is then
not counted in ``FRAMES_WRITTEN``.

The slave serves one access at a time. When a read and a write are both waiting, the read goes first, so a
read accepted in the same cycle as a write returns the value before the write.
Reading the ``_LO`` word of a changing value (``TIME_NOW``, ``WMARK``) captures its ``_HI`` word, which the
next read of ``_HI`` returns.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x43424430
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     -
     - [7:0] ``NUM_LINKS``, [15:8] ``WINDOW_DEPTH``, [31:16] ``DELAY_DEPTH``
   * - 0x010
     - ``CONTROL``
     - RW
     - 0
     - [0] ``ENABLE``: write 1 to start acquisition, 0 to stop it
   * - 0x014
     - ``COMMAND``
     - WO
     -
     - [0] ``ARM``, [1] ``TIME_LOAD``, [2] ``DMA_ERROR_CLEAR``; reads as zero
   * - 0x018
     - ``STATUS``
     - RO
     - 0x8
     - [0] running, [1] stopping, [2] armed (the shadow registers are locked), [3] DMA idle, [4] DMA error,
       [5] frame closing
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] applied, [1] arm refused, [2] frame written, [3] DMA error (set when the error starts), [4] frame
       record lost, [5] time sync mismatch, [6] stopped
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x030
     - ``LINK_ENABLE``
     - RW
     - all ones
     - One bit per link
   * - 0x034
     - ``SILENT_TIMEOUT``
     - RW
     - 256
     - [19:0] cycles, 64 or more
   * - 0x038
     - ``LATENESS``
     - RW
     - 1024
     - [15:0] ticks
   * - 0x03C
     - ``FLUSH_TIMEOUT``
     - RW
     - 256
     - [15:0] cycles
   * - 0x040, 0x044
     - ``TIME_SET_LO``, ``_HI``
     - RW
     - 0
     - Time base load value, ticks [31:0] and [48:32]
   * - 0x048, 0x04C
     - ``TIME_NOW_LO``, ``_HI``
     - RO
     -
     - Local time base, ticks
   * - 0x050, 0x054
     - ``WMARK_LO``, ``_HI``
     - RO
     -
     - Published watermark W, time units [31:0] and [55:32]
   * - 0x058
     - ``FRAME_INDEX``
     - RO
     - 0
     - Index k of the oldest open frame
   * - 0x100, 0x104
     - ``LM_BASE_LO``, ``_HI``
     - RW
     - 0
     - List-mode ring base in bytes. Bits [3:0] read as zero
   * - 0x108
     - ``LM_SIZE``
     - RW
     - 0
     - [23:0] list-mode ring size in records, 16 or more
   * - 0x10C
     - ``LM_RD_PTR``
     - RW
     - 0
     - [23:0] software read pointer
   * - 0x110
     - ``LM_WR_PTR``
     - RO
     - 0
     - [23:0] hardware write pointer
   * - 0x120 to 0x130
     - ``FR_BASE_LO``, ``FR_BASE_HI``, ``FR_SIZE``, ``FR_RD_PTR``, ``FR_WR_PTR``
     -
     -
     - Frame ring, laid out as the list-mode ring
   * - 0x200
     - ``ENERGY``
     - RW, shadow
     - 0x03FF0000
     - [9:0] ``ENERGY_LOW``, [25:16] ``ENERGY_HIGH``
   * - 0x204
     - ``PILEUP``
     - RW, shadow
     - 1
     - [0] reject singles flagged for pile-up
   * - 0x208
     - ``WINDOW``
     - RW, shadow
     - 230
     - [10:0] prompt window in time units, 1 to 1024 (230 units is 4 ns)
   * - 0x20C
     - ``DELAY``
     - RW, shadow
     - 14400
     - [14:0] delayed window offset in time units, above ``WINDOW`` (14400 units is 250 ns)
   * - 0x210
     - ``POLICY``
     - RW, shadow
     - 0
     - [1:0] multiples policy: 0 ``discard``, 1 ``all``, 2 ``highest``
   * - 0x214, 0x218
     - ``FRAME_LENGTH_LO``, ``_HI``
     - RW, shadow
     - 450,000,000
     - Frame length in ticks, 40 bits
   * - 0x21C, 0x220
     - ``FRAME_START_LO``, ``_HI``
     - RW, shadow
     - 0
     - Start of frame 0, ticks
   * - 0x224, 0x228
     - ``T_REF_LO``, ``_HI``
     - RW, shadow
     - 0
     - Decay reference time, ticks
   * - 0x22C
     - ``RATE_MANT``
     - RW, shadow
     - 0
     - R mantissa
   * - 0x230
     - ``RATE_SHIFT``
     - RW, shadow
     - 0
     - [6:0] R = ``RATE_MANT`` x 2^-``RATE_SHIFT`` half-lives per tick
   * - 0x234, 0x238
     - ``APPLY_TIME_LO``, ``_HI``
     - RW, shadow
     - 0
     - Apply time, ticks
   * - 0x300 to 0x338
     - active copies
     - RO
     - as shadow
     - The settings in use, at the shadow offset plus 0x100. They are loaded from the shadow set at start
       and at each apply
   * - 0x400 + 4r
     - ``ACCEPT[r]``
     - RW, shadow
     - all ones
     - Acceptance row r: bit c accepts modules (r, c) for c >= r. Bits below the diagonal are stored and
       ignored
   * - 0x480 + 4r
     - active ``ACCEPT[r]``
     - RO
     -
     - The table in use
   * - 0x800 + 4n
     - ``MALFORMED[n]``
     - RO
     - 0
     - Malformed words on link n since start, saturating
   * - 0x880
     - ``FRAME_RECORDS_LOST``
     - RO
     - 0
     - Frame records lost since start, saturating
   * - 0x884
     - ``FRAMES_WRITTEN``
     - RO
     - 0
     - Frames whose records were written since start

Start and stop
~~~~~~~~~~~~~~

Writing 1 to ``ENABLE`` while stopped starts acquisition: every buffer and window is cleared, the shadow
settings become active, W starts at ``FRAME_START`` and frame 0 starts there. The write gets SLVERR and
nothing starts when ``FRAME_START`` is earlier than the local time of the cycle in which the start takes
effect (equal is accepted), or when the shadow set is invalid (see arming). TREADY rises one cycle after the
start takes effect. Writing 1 while running has no effect. Since W starts at or ahead of local time, the
merge releases nothing until local time has passed ``FRAME_START`` by more than 6 ticks.

Writing 0 to ``ENABLE`` while running stops acquisition. The stop time is the local time of the stop cycle,
the first cycle in which the stop holds TREADY low. Every link's TREADY falls, the merge drains, any arm whose marker has not been inserted is cancelled, and the frame
that contains the stop time becomes the last frame. It ends at the stop time and its header is marked
truncated. When its records have been written, ``STATUS`` returns to stopped and ``IRQ_STATUS.STOPPED`` is
set. Writing 1 to ``ENABLE`` while stopping gets SLVERR, and writing 0 while stopped or stopping does
nothing. The DMA keeps writing what it holds.

Every single taken before TREADY fell is counted exactly once, in one frame of this run. A single before
the stop time is counted as it would be during the run. A single at or after the stop time is counted
``range`` in the last frame, however far ahead it is. This holds however far ahead of local time the links
stamp their words, because the stop reaches the merge 7 cycles after the stop cycle, and until then W stays
6 ticks behind local time. No single at or after the stop time is released before the stop is known, and
the frame that holds the stop time cannot have closed. The merge releases those at or before the close
point of the last frame (the stop time plus the close delay) to the sorter with that slot, and counts the
later ones itself, without releasing them, before the last close marker. The released ones take part in
windows as usual, and their pairs form records and count in the last frame. The last close marker is inserted only once
every stream has ended. The merge and the link FIFOs are then empty, and a second start finds them as
after reset.

This also holds where the ingress decides the frame itself. A single dropped as ``overflow`` or ``order``
and stamped at or after the stop time is counted ``range`` in the last frame, and the dead ticks of a
heartbeat stamped at or after the stop time count in the last frame. A single far ahead of local time
counts by the time given to it under ingress rules. The ingress decides this against the stop time itself
for every word taken in the last 3 cycles before the stop, whatever the published view shows by then.

A drop stamped at or after the local time 3 cycles after its take is held by its link's ingress, because
the stop time is not known yet. It is counted within 36 cycles after local time reaches its stamp, and the
frames as they stand then decide its frame and whether it is ``range``. At a stop, every drop still held
is counted against the stop time within 24 cycles of the stop cycle, before its link's stream ends. For
example, with the stop time at tick 1,000,000, an ``order`` drop taken at tick 990,000 and stamped at tick
995,000 is counted ``order`` when local time passes 995,000, and one stamped at tick 1,000,010 is counted
``range`` in the last frame at the stop.

A held drop is counted in a cycle in which its link passes no single or heartbeat into its order check.
A link that takes a single or heartbeat in every cycle leaves no such cycle, so its ingress then holds
TREADY low for one cycle. This happens in cycle c of a run only when the link took a single or heartbeat
in each of the cycles c - 6 to c - 3 and local time has passed the stamp of a held drop. TREADY is never
held low in two cycles in a row this way, and each such cycle lets one held drop be counted, so a link
sees at most as many of them as it has drops held. For example, a link that takes 400 words in a row
while 4 of its drops fall due loses 4 cycles of its port.

Each link holds up to 4 such drops. A drop that finds 4 held is counted when its order check resolves, as
if it were not ahead, and keeps the outcome and frame given to it then even when a stop comes before
local time reaches its stamp. This is the one case in which a single at or after the stop time can be
counted outside ``range`` of the last frame, and it needs more than 4 drops on one link stamped ahead of
local time at the same time.

Dead ticks are never held. A heartbeat taken before the stop and stamped ahead of local time may already
have had its dead ticks filed in the frame after the frame of local time, and so may a drop that found
its store full. When the stop leaves that frame unwritten, the ingress files them again as dead ticks
and ``range`` of the last frame, one drop per cycle, before its link's stream ends.

The last frame is the frame that holds the stop time, with two special cases. A stop before
``FRAME_START`` makes frame 0 the last frame, with length 0 and marked truncated. A stop exactly on a
boundary B(k+1) lets frame k close at its full length, untruncated, and the last frame is frame k+1 with
length 0, marked truncated. In both cases every single at or after the stop time counts ``range`` in that empty last frame.

For example, with the stop time at tick 1,000,000, a single at tick 999,999 is counted under its own
outcome in the last frame, and singles at ticks 1,000,000 and 1,000,300 (the second one past the close
point of 1,000,264 ticks) are both counted ``range`` in the last frame.

Ring ``BASE`` and ``SIZE`` can be written only while acquisition is stopped (not running and not stopping)
and the DMA is idle. A change of ``BASE`` or ``SIZE`` resets that ring's ``WR_PTR`` and ``RD_PTR`` to zero,
and rewriting the same value changes nothing.

Disabling a link in ``LINK_ENABLE`` drops its TREADY at once and makes it silent once its FIFO is empty.
Enabling it again lets it revive with its next accepted word.

Time base
~~~~~~~~~

``COMMAND.TIME_LOAD`` and ``i_time_sync`` load the local time base from ``TIME_SET`` while acquisition is
stopped. ``TIME_LOAD`` while running or stopping gets SLVERR. A pulse on ``i_time_sync`` in cycle c while
running or stopping loads nothing. It sets ``IRQ_STATUS.SYNC_MISMATCH`` if L(c + 1) differs from
``TIME_SET``, which is the value a pulse while stopped would give L(c + 1). For example, a pulse with L(c)
= ``TIME_SET`` - 1 reports no mismatch, and one with L(c) = ``TIME_SET`` reports one.
The local time base counts up by one every cycle from reset, which clears it.

Shadow settings and apply
~~~~~~~~~~~~~~~~~~~~~~~~~

The acquisition settings (0x200 to 0x238 and ``ACCEPT``) are shadowed. At start the shadow set becomes active.
While running, software writes the shadow copies and ``APPLY_TIME`` and writes ``COMMAND.ARM``. Arming
checks the set and refuses it with SLVERR and ``IRQ_STATUS.ARM_REFUSED`` when ``DELAY`` <= ``WINDOW``,
``WINDOW`` is 0 or above 1024, the frame length is outside ``FRAME_LEN_MIN`` to 2^40 - 2^23 ticks,
``ENERGY_LOW`` is above ``ENERGY_HIGH``, ``POLICY`` is 3, ``APPLY_TIME`` is not later than W when the merge
takes the arm, acquisition is not running, or a set is already armed. While a set is armed, writes to the
shadow registers get SLVERR.

An arm that passes every other check goes to the merge, which decides it against the W it publishes in the
cycle it takes the arm, 5 cycles before ``BVALID`` of the write rises. W does not move from that cycle until
the merge has decided, which takes 3 cycles. A reset in that time drops the arm and its response, as it does
for any access in flight. An accepted arm holds W at or below ``APPLY_TIME`` until the apply marker is in, so
an arm answered OKAY gives the new set to every single at or after ``APPLY_TIME``. The response to such an
``ARM`` write comes 5 cycles later than the response to any other write.

The armed set takes effect at ``APPLY_TIME``, by the timestamps of the singles, never by their arrival.

.. list-table::
   :header-rows: 1

   * - Setting
     - Applies to
   * - ``ENERGY``, ``PILEUP``
     - singles at or after ``APPLY_TIME``
   * - ``WINDOW``, ``DELAY``
     - windows opened by singles at or after ``APPLY_TIME``
   * - ``POLICY``
     - windows opened at or after ``APPLY_TIME`` (a prompt window opens at its opener's time, a delayed
       window at its opener's time plus ``DELAY``)
   * - ``ACCEPT``
     - pairs formed at or after ``APPLY_TIME``. Under ``all`` a pair is formed at its later single's
       time, under ``discard`` and ``highest`` at the end of its window (the opener's time plus
       ``WINDOW``, plus ``DELAY`` for a delayed window)
   * - frame length, ``T_REF``, R
     - frames that start at or after ``APPLY_TIME``
   * - ``FRAME_START``
     - the next start only

``APPLY_TIME`` on a frame boundary counts as at the boundary. When every stage has taken the set and the frame
settings are bound, the armed bit clears, the shadow registers unlock, the active copies show the new set, and
``IRQ_STATUS.APPLIED`` is set.

A stop cancels an arm whose apply marker has not yet been inserted. The shadow registers stay locked for 8
cycles after the stop, and if the marker still appears in that time the apply completes. Once the marker is
inserted, the apply completes when the marker has left the sorter and either the frame settings are bound
or the run has ended (no frame can then start after ``APPLY_TIME``). A marker still inside the sorter when the
run ends is dropped without the applied interrupt.

Meeting requests
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A write to ``IRQ_STATUS`` clearing a bit and a hardware event setting it in the same cycle
     - The bit stays set
   * - A read and a write accepted in the same cycle
     - The read returns the value before the write
   * - ``ARM`` and a stop in the same cycle
     - The stop wins and the arm is refused
   * - ``ARM`` while W is about to reach ``APPLY_TIME``
     - W stands still while the merge decides. The arm is refused when W is at or past ``APPLY_TIME`` in
       the cycle the merge takes it, and is otherwise applied to every single at or after ``APPLY_TIME``
   * - A stop after the apply marker was inserted
     - The apply completes, then the run stops
   * - A ring base or size write while running, stopping, or while the DMA is not idle
     - SLVERR, nothing changes
   * - Two bursts outstanding and an error on the first
     - ``WR_PTR`` stays before the first, every record of the second is counted under ``lost_bus``
   * - A record and a frame record for the same cycle
     - They use separate buffers and rings, and bursts alternate between the rings
   * - A close of frame k and an apply marker at the same W
     - Both markers keep their stream order, and each frame uses the settings bound to it
   * - A single and a heartbeat of another link with the same time
     - The single is released, because a heartbeat at h only promises nothing below h
