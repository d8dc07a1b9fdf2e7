Chimbote-DAQ architecture
=========================

Chimbote-DAQ takes singles from up to 32 detector modules, puts them in one time-ordered stream, pairs them
into prompt and delayed coincidences, and writes list-mode pairs and per-frame records to host memory. The
part that makes it different from the processors it replaces is the accounting. Every single that enters
lands in exactly one outcome counter of exactly one frame, picked by the single's own timestamp, and every
frame record carries the busy ticks of each stage. Dead time can then be audited from the records instead
of being modelled from singles rates.

This note explains how the block does that, for a designer joining the team. The ports, registers and
record layouts are in the interface specification, and the decay corrector has its own note.

Units and data flow
-------------------

.. code-block:: text

    link 0..N-1        +---------+   +-------+   +--------+   +-----+   AXI4 128-bit
    AXI4-Stream ------>| ingress |-->| merge |-->| sorter |-->| DMA |--> host rings
    64-bit             +---------+   +-------+   +--------+   +-----+
                            | lane       | late,      | outcomes,   ^ frame records
                            v events     v markers    v stats       |
                      +------------+  frame view  +-------------+   |
                      | accountant |<------------>| frame stats |---+
                      +------------+              +-------------+
                                                     |      ^
                    AXI4-Lite -----> control         v      |
                                                  +-----------+
                                                  |   decay   |
                                                  +-----------+

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Job
   * - link ingress
     - ``cbd_link_ingress``
     - Parse link words, extend time to 56 bits, check order, buffer 64 words, detect silence, send lane
       events
   * - watermark merge
     - ``cbd_merge``, ``_leaf``, ``_node``, ``_root``
     - Release singles in (time, link) order behind the watermark, mark late singles, tag frames, insert
       the apply and close markers
   * - coincidence sorter
     - ``cbd_sorter``, ``_qual``, ``_window``, ``_delay_line``, ``_records``, ``_stats``
     - Qualify singles, run the prompt and delayed sliding windows, apply the multiples policy and the
       acceptance table, decide each single's outcome, queue pair records
   * - accountant
     - ``cbd_acct``, ``_timebase``, ``_sequencer``, ``_counters``, ``cbd_frame_slot``,
       ``cbd_counter_bank``
     - Local time base, frame sequencer and view, two-step close, loss and busy counters
   * - frame statistics
     - ``cbd_frame_stats``
     - Per-module statistics and the frame record builder
   * - decay corrector
     - ``cbd_decay``, ``cbd_serial_mult``, ``cbd_decay_tables``
     - Decay factor per frame and corrected statistics
   * - output DMA
     - ``cbd_dma``, ``_ring``, ``_issue``, ``_wdata``
     - Two host rings and the AXI4 write master
   * - control
     - ``cbd_ctrl``, ``_axil``, ``_regs``, ``_modes``
     - Registers, shadow settings, arm and apply, start and stop, interrupts

Shared pieces live in ``rtl/common``: the RAM wrappers (``cbd_ram_1r1w`` and ``cbd_ram_1p``, which map
arrays over 4,096 bits to the ASAP7 macros when ``CBD_ASAP7_MACROS`` is defined), a FIFO, a skid buffer
and the two-stage 56-bit time compare. A read of ``cbd_ram_1p`` (``i_en`` with ``i_wr`` low) returns its
data in the next cycle, and the data holds through writes and idle cycles until the next read.

Time
----

Everything runs on one clock, and a tick is one cycle. Times are 56-bit counts of 1/128 tick, and every
compare is modular, so the 56-bit wrap (about 7 days at 450 MHz) is ordinary. A full 56-bit compare takes two
pipeline stages (``cbd_time_cmp`` splits the subtract and registers the carry), and no such compare shares a
cycle with other logic. Inside loops we never compare 56 bits. The merge tree works on 37-bit keys and the
sorter on narrow ages, as described below.

Link ingress
------------

Each link has its own ingress. TREADY stays high while acquisition runs, apart from the odd cycle we take to
file a held drop (below), so the detector is hardly ever stalled. A full FIFO drops singles (outcome
``overflow``) rather than pushing back. Heartbeats and epochs are never dropped. The newest heartbeat and
the newest epoch wait in holding registers and go into the FIFO ahead of any later word, and a newer
heartbeat simply replaces a held one because it is the stronger promise.

Time extension uses the local time base until the link's first epoch word, which matters when the time
base was set long before the start. The FIFO holds raw 64-bit words. The write side inserts an epoch word
whenever the epoch it used changes, so the read side can rebuild the same 56-bit time.

Only words accepted in time order restart the silence timer, and an epoch word does so only once the link
has a bound. A link whose words are all rejected (a bad epoch after a wrap, say), or that sends nothing
but epoch words, therefore still goes silent, and the merge stops waiting for it. A link whose words are
accepted but stay more than ``LATENESS`` behind local time for ``SILENT_TIMEOUT`` cycles is lagging, and
the merge treats it as silent too, so a slow link costs only its own singles, which then count late.

A word 2^31 units or more ahead of local time is rejected as an order error and counted by local time.
Such a word usually comes from a detector that held it across a stop and a time reload. If we let it
through, it would become the link's order reference and every later single would count ``order`` for
seconds, and the merge leaf would hold it back anyway.

At a stop, drops and dead ticks stamped at or after the stop time belong to the last frame. The published
view shows the cut only several cycles after the stop, so every ingress compares its words with the stop
time itself from two cycles after the stop on. The bank of the stop time is the same for every link, so
the accountant works it out once against the view of the stop cycle, holds it in a register and fans it
out with the cut flag.

A drop stamped ahead of local time is not filed when its order check resolves. Each ingress keeps up to
four such drops (25 bits of stamp and an outcome bit each) and looks at one of them per cycle. Once local
time has passed a stamp, the drop goes through the frame slot and stop compares of the order check
pipeline in a cycle where no single or heartbeat needs them, and is filed like any other drop. After the
cut every held drop goes that way at once, and the stop compare makes the ones at or after the stop time
``range``. A drop that finds four held is filed when it resolves.

A link that sends a single or heartbeat in every cycle never leaves such a gap, so the scan keeps a due
drop as its candidate, and after four cycles in its way we drop TREADY for one cycle. Two cycles later
the missing word leaves the gap, and the drop goes. The detector only holds its word for that cycle, and
each held drop costs at most one such cycle. With four drops due at once on a busy link the last one
reaches its lane 32 cycles after local time reaches its stamp (``ingress`` unit test, busy link). The
interface specification allows 36, which is the 32 cycles in the store that ``a_held_drop_leaves``
allows once a drop is due plus the four cycles to the lane.

A drop that finds the store full is still filed at once, and so it keeps its outcome if a stop then falls
before its stamp. The store fills only with drops stamped ahead of local time, and a slot frees only once
local time reaches a stamp, which can be 2^24 ticks (37 ms) away. Stalling the link until then would move
those losses into the detector, where no frame record counts them. A full FIFO drops singles rather than
pushing back for the same reason. The stall would also have to start at the take, five cycles before the
order check shows that a word is an ahead drop, so every word in flight needs a free entry. A link at full
rate would then need five entries more than it has drops held to run unstalled. A store large enough to
never fill is not small either, so we keep the exception and the specification states it.

Dead ticks are never held, and neither is a drop that found the store full. Either can already have been
filed in the open frame after the frame of local time. Each ingress keeps a tally of those since the bank
of local time last changed. If the stop lands in that frame we forget the tally, otherwise that frame is
never written, and we file the tally again as ``range`` and dead ticks of the last frame, one drop per
cycle. The link stays busy until then and until its held drops are filed, so its stream ends afterwards
and the last frame waits for it.

Watermark merge
---------------

The merge is a tournament tree of 2-way nodes with one leaf per link. Every leaf offers something every
cycle: a single, a late token or a bound. A bound is a promise that nothing below it will come from that
leaf. A node forwards the smaller of its two heads and consumes it, so bounds flow up the tree like singles
and the root sees a single stream in key order. The root's watermark W is simply the key of the last thing
it forwarded.

Keys in the tree are 37 bits, the low 32 bits of time and the 5-bit link index, compared modularly. That
is only safe while every two keys at a node lie less than 2^31 units apart. The leaves enforce it. A
single 2^30 units or more ahead of the W its leaf last saw waits there, and the leaf offers a bound clamped
to that W plus 2^30 - 1 units instead. We keep the other half of the window free because a late token or a
revived single keyed against an older W can meet a bound clamped to a newer one at the same node. A
single below the W it saw becomes a late token carrying that W as its key. A bound below that W is raised to
it. The root extends each key back to 56 bits from its own W.

The published W reaches the leaves a few cycles late, so a revived link can slip a single in between what
the leaf saw and what the root has already published. The root therefore checks every single's full key
against its published W and counts it late if it is below. Late singles are counted and never released, so
the output never goes backwards.

A silent link offers local time minus ``LATENESS``. That keeps W moving when links pause, and keeps it finite
when every link is silent. The root also never moves W to local time minus 6 ticks or beyond, even when every
link stamps ahead of local time. A stop takes 7 cycles to reach the root's decisions, so the stop time is
always known before W can pass it. The hold point is capped at W + 2^30 units, inside the key window of every
head, so a 37-bit key compare decides. ``APPLY_TIME`` and the frame boundaries are compared on all 56 bits in
the compare stages, so they need no cap. Items at or below W never wait for the hold, and while the hold point
is still below W after a start far ahead of local time, only the moves of W wait. The hold is lifted once the
view shows the last frame, and the end-of-stream item is never held.

At a stop each leaf, once its link is drained, offers an end-of-stream item that the nodes order after every
key. A link is drained once its FIFO is empty and no word it took is still on its way there, so a silent link
revived by a word in the last cycles before the stop cycle ends its stream behind that word. The root closes
the last frame only when the end-of-stream item reaches it, and it counts every single past the last close
point as ``range`` in the last frame instead of releasing it, so nothing stays behind in the merge. Drops and
dead ticks at or after the stop time are put in the last frame by the ingress, as described under link
ingress.

W travels in the stream. Every item the root sends to the sorter carries the W published with it, and a
stage acts only on a W that arrived behind the singles it covers. Because the stream stalls as a whole, no
window can close before its members have arrived.

Frames and the close
--------------------

The accountant owns the frame view: the index k and the boundaries B(k), B(k+1) and B(k+2), fanned out
through registers. Frames k and k+1 are open. Each event picks its bank (the parity of its frame index) with
``cbd_frame_slot``, which compares the event's tick with the boundaries over two cycles. An event outside
the open frames is counted as ``range`` in the nearest open frame.

Closing frame k takes two steps, because events for k can still be in flight when W passes its end.

1. When W is about to pass B(k+1) plus the close delay (the largest ``DELAY`` plus the largest ``WINDOW``),
   the root inserts a close marker into the stream and the view marks k closed. From then on an event for k
   counts as ``range`` in frame k+1.
2. The sorter passes the marker on only after every event of the frame k items ahead of it has left.
   A single of frame k+1 just before the close point may still have its prompt window open, because W
   passes the close point only after the marker, and its outcome follows the marker into bank k+1. The
   accountant then waits a fixed drain time that covers every event pipeline, flushes the accumulators of
   bank k, and hands the frame to the statistics unit, which reads and clears both banks and writes the
   records. Only then does the view advance and frame k+2 open.

While frame k+2 is not yet open the root holds back anything at or after B(k+2). If W jumps over several
frames, each closes in turn and gets its own records.

Frame settings are bound to a frame when its boundary is computed, into a descriptor with the index, start,
length, ``T_REF`` and R. A truncated last frame carries its actual length. An arm whose ``APPLY_TIME`` falls
at or before B(k+1) rebinds frame k+1, and meanwhile the root holds its release at B(k+1).

Coincidence sorter
------------------

Qualification checks the energy window and the pile-up policy. Every qualified single then opens its own
prompt window in a sliding buffer of ``WINDOW_DEPTH`` entries. Comparing a new single with 32 open windows
by 56-bit time each cycle would not close timing, so each entry keeps a narrow saturating age instead. The
gap between consecutive singles is computed feed-forward and added to every entry's age, and a single is a
candidate of an entry when the entry's new age is within ``WINDOW``. The close test works the same way with
the gap between the item's W and the newest single.

An entry closes as soon as W has passed its window, whatever the state of older entries. One close issues
per cycle, and the entry is free for the next window when the close pipeline ends. A close resolves the
window under the multiples policy, looks up the acceptance table, and sets outcome flags on its opener and
on its candidates. We keep these flags apart from the window entries, in an outcome store of twice
``WINDOW_DEPTH`` places in arrival order, because a single whose window has ended can still be a candidate
of an older window that is open. The store sends its oldest outcome once that single's window has closed.
Every older window has closed and written its flags by then, so the outcome is exact.

A new window takes the lowest free entry, and closes issue lowest entry first, except that the windows of
the four oldest singles in the store go ahead. Lowest first alone can starve an old window. Take 32 singles
7 units apart and then one every 224 units with ``WINDOW`` 230, all arriving at one item per cycle. The
33rd single makes 31 windows due at once, and from then on every arrival makes one more due, in a low entry
that the last closes freed. Those keep passing the old due windows in high entries, whose outcomes hold up
the store until it fills and stops the stream. The four places cover the three cycles from an issue to the
release of its outcome, so the store head moves on every cycle while such a backlog drains.

With one ``WINDOW``, windows end in the order they open, so the store holds little more than the open
windows. After an apply that shortens ``WINDOW``, short windows can end behind a long one, and their
outcomes wait in the store until the long one closes. For example, with ``WINDOW_DEPTH`` 32, a window of
1024 units followed by 63 singles 5 units apart under ``WINDOW`` 1 fills the 64 places. The next single
then gets ``window_full`` although only one window is open. The interface specification states this
rule.

A single that finds every entry taken or the store full first waits one cycle, in which its own time makes
every window that ends before it due. It then waits for as long as a close or a store release is pending,
and gets ``window_full`` only when nothing is left to close. A full store then means that its oldest
single's window is still open, as the rule requires. In the example above, a single at 1,024 units is a
candidate of the long window and gets ``window_full``. A single at 1,025 units waits five cycles for the
long window to close and its outcome to leave, and then opens its window.

Every qualified single also enters the delay line with its own ``WINDOW`` and ``DELAY``. When the live
stream reaches its time plus ``DELAY`` it moves into the delayed window, which works like the prompt window
on the live singles. A delayed window that cannot open (delay line full, delayed buffer full, or a
decreased ``DELAY``) is skipped and counted. The stream never waits for it, because W travels with the
stream and a stall there would never end.

Whether the delayed buffer is full is judged at the window's own start, not by which entries have closed.
One W step can pass several delayed windows, and W then closes the first ones before the later ones fall
due. A later window that starts before such a window ends must still find it open. Each delayed entry
therefore has a flag that says it still counts as open. The flag is set when the window moves in and
cleared by a registered compare, in every entry and every cycle, of its end with the start of the window
at the head of the delay line. The close does not touch it. A move takes the lowest free entry, one that
has closed and no longer counts as open. When no entry is free, or every flag is set, the move waits one
cycle. In that cycle the compares run against its own start, and every entry that ends before the start
turns due. The move is then skipped if every flag is still set. Otherwise an entry with a clear flag has
ended before the start, so it is due and its close is waiting or in the pipeline. The move waits until a
close frees an entry. This also covers the case in which the entries that have closed all still count as
open and the one that has ended is still closing. Ends can come out of order after an apply that shortens
``WINDOW``, and this test still counts only the windows that are open.

For example, take 16 delayed windows that start at T + ``DELAY`` and end 8 ticks later in a 16-entry
buffer. A window starting 2 ticks later is skipped and one starting 9 ticks later opens, even when a single
heartbeat has moved W past all of them.

The head compare works on the narrow stream clock, which repeats every 2^18 units (about 4.6 us), so a flag
must not wait long for a start that passes its end. We therefore also clear it when the window stage
finishes an item while the entry is already due. The entry's end then lies behind the W that the item
started from, so every window that could start before the end has moved in or been skipped during that
item. This keeps every compare within the clock range.

A qualified single brings one delayed window on average, and the windows due for an item move in while
the item is in the window stage, one per cycle. On its own that gives about 0.75 items per cycle, because
an item with two windows due takes two cycles and a cycle with none leaves the move unused. We therefore
let the windows due for the next item move in ahead of it, when that item is a qualified single and the
delayed buffer has free entries. A cycle in which the present item has no window due moves up to two of
them, and the cycle of its last move one more, so the buffer opens up to two windows per cycle. An early
window starts after the present single, so it never takes that single, and only a window of the present
item goes through the join compares. It is never skipped, because a free entry means fewer open windows
than entries at its start. It still counts in the delay line until its own item arrives, so a full delay
line skips the same pushes as before. Nothing moves early while a marker is in the window stage or next
in line. The delay line keeps its oldest entries in a sixteen-entry prefetch queue in front of a RAM
that reads one word per cycle, which covers the runs of cycles with two moves.

With every item a qualified single, the sorter takes 0.979 items per cycle under ``all`` and 0.972 under
``highest`` (``make test``, the ``sorter`` test, 6,002 items in 6,131 and 6,176 cycles). An item that
still has two or more windows due when it reaches the window stage takes a cycle for each of them.

Pair records go through a record queue that sends one record per cycle to the DMA and never waits for
it. Under all pairs a single can pair with every open prompt and delayed window at once, so we don't build
its records when it arrives. The queue takes the arrival as one entry, holding the window entry flags of
its pairs and its own fields, and the output stage builds one record per cycle from the head entry. A
record formed at a close is a queue entry of its own.

The output stage reads the earlier single of a pair from its window entry while that entry is open. Every
window entry has a count of the queued pairs that name it. When an entry with a nonzero count closes, its
fields (the single and its window start) are copied into the partner store, which has one place per window
entry, and the count moves with them. The pairs then read the store, and the window entry is free for the
next single at once. The queue is in order, so every pair of the moved single leaves before any pair of the
single that opens next in the same entry. A second close in the same entry waits only while the single
before it still has pairs in the store, and a close also waits for at most two cycles while an arrival that
names the entry is on its way in. Such a held close delays outcomes, and it holds up the stream only when a
window buffer is full and every entry that has ended is held. Note that this needs a pair to wait longer
than the window takes to open a whole buffer of singles after the moved one, which a queue draining one pair
per cycle rarely allows.

A count of the pairs held decides in one cycle whether an arrival is kept, and an arrival is kept or lost
whole, so losses follow from the pairs ahead of it as the interface specification states. The queue has 64
entries in four banks, so the three writes of a cycle (two close records and an arrival) always go to
different banks and every bank stays small enough for flops. No entry holds fewer than one pair. Arrivals
may fill all but six pairs (58). The six are kept for close records on their way in, up to three from each
window, because a record enters two cycles after its close issues and the level lags a cycle. Only closes
under ``discard`` and ``highest`` form records, so only they wait while the arrivals' share is full. A close
under ``all`` has no record to wait for.

Output DMA
----------

The DMA keeps a buffer per ring and writes 16-beat bursts that never cross a 4 KB boundary or the end of the
ring. An allocation pointer decides whether a record fits, counting records that are buffered and in flight,
and the visible write pointer moves only as responses return. Up to four bursts are outstanding, and the two
rings take turns when both have a burst ready. An error response stops the DMA with the write pointer at the
failed burst until software clears the error.

Each ring keeps a flush timer that holds the age of its oldest waiting record. When a burst takes every
waiting record, the timer starts again with the next record that arrives. When a full burst leaves records
behind, the next one becomes the oldest, and its age has to come from when it arrived, not from the burst.
We stamp every record with a free-running 16-bit cycle count as it enters and keep the stamps in a small RAM
beside the record buffer (``u_stamps``). Whenever more records wait than the next full burst takes, the
ring reads the stamp of the first record behind that burst. In the cycle after a grant the timer is loaded
from that stamp, while the request is held back anyway for the issue position to settle, so the stamp
costs no extra cycle. For example, with ``FLUSH_TIMEOUT`` 256 and a record that arrives in cycle 6,350
behind a backlog, the ring asks for the part burst in cycle 6,606 however late the full bursts ahead of it
went, and AWVALID rises in cycle 6,607 if the bus is free.

The stamps are 16 bits wide, so a record that waits 65,536 cycles or more behind the bursts ahead of it
(a bus stalled that long) gets an age that has wrapped, and it can go up to ``FLUSH_TIMEOUT`` cycles late.
The stamp RAMs hold 2,560 bits in flops (128 by 16 for list-mode records, 32 by 16 for frame records).

Control and apply
-----------------

Acquisition settings are shadowed. Software writes the shadow copies and ``APPLY_TIME`` and arms. The arm goes
to the root, which stops W for three cycles, compares that W with ``APPLY_TIME`` and, if it takes the arm,
holds W at or below ``APPLY_TIME`` from the next cycle on. The register file answers the write with the root's
decision, so the check and the hold can never disagree. The root publishes W = ``APPLY_TIME`` and then inserts
the apply marker, so every window that ends before ``APPLY_TIME`` is resolved under the old settings whatever
the heartbeat timing. Each stage loads the new set when the marker reaches it, and frame settings reach frames
through the descriptors.

Budgets
-------

At 450 MHz the cycle is 2222 ps and a 32-bit add takes about 1100 ps at the slow corner. The latency target
is ``LATENESS`` + ``DELAY`` + 64 cycles from the link port to a single's decision. The waits on event time
take ``LATENESS``, ``DELAY`` and ``WINDOW``, and the pipeline takes the rest. The reference scan runs 8 Mcps
on every link, which is 0.57 singles per cycle at the sorter.

With nothing holding it, a single leaves the merge root 10 + log2(``NUM_LINKS``) cycles after its leaf takes
it (15 at 32 links), and at most that plus 6 cycles after its leaf takes the last bound that held it (21 at 32
links, checked in the ``merge`` unit test). The local-time hold keeps a single until local time has passed it
by more than 6 ticks, which counts against the latency target only when ``LATENESS`` is below 7 ticks. Each
arm that reaches the root stops its decisions for 3 cycles. An ``ARM`` write takes at least 9 cycles from
request to response, so even a host that repeats refused arms stops the root for at most a third of the time.