Formal proofs
=============

The proofs cover what simulation misses most easily in this block: a single that is lost or counted twice
on its way from a link port to its outcome counter, a merge that releases out of order or too late, and a
pair that is counted both as prompt and as delayed. Every proof runs in SymbiYosys at 4 links, a 4-entry
window and an 8-entry delay line (``NUM_LINKS`` = 4, ``WINDOW_DEPTH`` = 4, ``DELAY_DEPTH`` = 8), and
every one is a bounded model check, so its depth is part of its result.

Running the proofs
------------------

``make formal`` runs every task of every ``formal/*/*.sby`` from the repository root, each in its own
folder ``build/formal/<proof>/<task>``, with up to ``FORMAL_JOBS`` tasks at a time (the number of cores by
default). It prints one line per task with the result, the mode and depth and the wall time, and it fails
unless every task passes. A failed, undecided, broken or timed-out task (``FORMAL_TIMEOUT``, 3600 s per
task by default) fails the target. One task can be run alone, for example:

.. code-block:: sh

   sby -f formal/conservation/cbd_conservation.sby merge

Conservation
------------

The property is the one the interface specification promises for every single: it ends under exactly
one outcome in exactly one frame. The outcome events leave the chain at four places, so these are the
ports we watch:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Outcomes
   * - ``cbd_link_ingress.o_lane`` (drop)
     - ``overflow``, ``order``
   * - ``cbd_merge.o_event``
     - ``late``
   * - ``cbd_sorter.o_events[0]``
     - ``energy``, ``pileup``, ``window_full``
   * - ``cbd_sorter.o_events[1]``
     - ``paired``, ``geometry``, ``multiple``, ``unpaired``

We split the property in two. (a) Every single accepted at a link port produces one outcome event and
never a second one. Plain counters per module count the singles taken and the events seen, the events
may never outnumber the singles, and once the chain is drained the two must be equal. (b) Every outcome
event lands in exactly one frame. Its bank must be that of a frame the accountant has not started to
flush, and an event without the range bit must land in the frame of the single's own time.

Drained means that the frame view has been running, that the sorter has taken an item whose watermark is
later than every single plus ``WINDOW``, and that no link word has arrived, all for the last 32 cycles.

What the proof drives
~~~~~~~~~~~~~~~~~~~~~

The full top with its counter RAMs is far too large, so the proofs cut it after the sorter and replace
control and the accountant by free inputs that are constrained to what those units may legally do.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Input
     - How it is constrained
   * - Link words
     - Built from free inputs. A word time is local time plus an offset of at most 2^17 units, so the
       nearest-epoch extension gives the time back exactly. After the first epoch word, a word in a new
       epoch goes out as an epoch word first. Reserved words and malformed epoch words are allowed. With
       the link contract (``IN_ORDER``) times never decrease and never lag local time by more than
       ``LATENESS``. Without it, any order is allowed, so ``order`` and ``late`` occur
   * - Frame view
     - A stand-in for the accountant. The view is published some cycles after start with B(0) =
       ``FRAME_START`` and free lengths of at least 512 ticks. ``closing`` rises 1 to 4 cycles after
       ``o_close_inserted``, the bank is flushed ``EVENT_DRAIN_CYCLES`` (24) cycles after the sorter lets the
       close marker out, and the view advances any time after that, at most twice
   * - Settings
     - Free and held for the run, within their register limits. No arm and no stop
   * - Reset
     - Asserted in the first cycle only. Start comes any time after that

Each of the three units has a proof of its own next to the chain, because the solver cannot relate a
word time at a link port to an event bank several units later. The stage proofs drive their unit's
inputs the way the unit before it would.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - Task
     - Cut and sizes
     - Property
   * - ``chain``
     - ingress x4, merge, sorter, 4 words per link, any order
     - (a) per module and per stage (ingress, merge, sorter), outcome codes on each port, close handshake,
       no event in a flushing bank
   * - ``sorter``
     - sorter, 8 singles from a stream that keeps the merge output rules (W never decreases, no single
       below it, close marker with the previous W)
     - (a) per module and per slot, so every outcome also carries the slot its single came with, and the
       outcome codes
   * - ``sorter_marker``
     - as ``sorter``
     - the close marker leaves (``o_marker_valid``) only after the outcomes of every single ahead of it
   * - ``merge``
     - merge, 4 items per link in time order per link, silent links, sorter ready free
     - (a) per module (release or ``late``), a released single without the range bit carries the bank
       of its own frame, in-range late events per frame, close marker once per frame with the published W
   * - ``ingress``
     - one ingress, 6 words, any order
     - every output single equals the next single taken in order, every order drop and dead-tick event
       matches the next expected one with the bank of its own frame, outputs in time order, no event in
       a flushing bank
   * - ``*_reach``
     - as the task of the same cut
     - covers: the outcome events, markers and drops the checks above talk about do occur within the
       same depth

Every task keeps all times within 2^15 ticks (local time starts between 2^12 and 2^13 ticks, and frame
lengths stay below 2^12 ticks). The time width is fixed by the package, so we narrow the values rather
than the types. The 56-bit wrap and the 40-bit epoch edge are left to the simulation below.

Results
~~~~~~~

Measured on a shared 8-core machine under heavy load, so a quiet machine will be faster.

.. list-table::
   :header-rows: 1
   :widths: 18 14 10 12 14 32

   * - Task
     - Engine
     - Depth
     - Result
     - Wall time
     - Note
   * - ``chain``
     - smtbmc yices
     - 15
     - pass
     - 512 s
     - drained is out of reach at this depth
   * - ``sorter``
     - smtbmc yices
     - 14
     - pass
     - 405 s
     - drained is out of reach at this depth
   * - ``sorter_marker``
     - smtbmc yices
     - 14
     - **fail**
     - 15 s
     - counterexample at step 12, below
   * - ``merge``
     - smtbmc yices
     - 16
     - pass
     - 404 s
     - drained is out of reach at this depth
   * - ``ingress``
     - smtbmc bitwuzla
     - 16
     - pass
     - 252 s
     -
   * - ``ingress_reach``
     - smtbmc bitwuzla
     - 16
     - pass
     - 15 s
     - a single out, an order drop and a dead-tick event by step 11

Counterexample: close marker ahead of an open window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sorter_marker`` fails in the sorter. With ``WINDOW`` = 1024 units, a qualified single s at W + 0x420
(module 2) is followed by an ``ITEM_CLOSE`` whose watermark is the previous W (s.time + 0xe0), then by
a single whose watermark passes s.time + ``WINDOW``. We expect the close outcome of s before
``o_marker_valid``. The sorter lets the marker out 7 cycles after taking it, with s still in an open
window, and the outcome of s comes later.

The chain simulation shows what this costs. When the heartbeats carry W over the close point of frame k
in one step, the last windows of frame k are still open at the marker. Their close outcomes come after
the bank has been flushed, or after the view has advanced, and then land with bank k[0] in frame k + 2.
The root sends the marker with the previous W, as the specification asks, so the sorter must keep the
marker back until every window opened before it has closed.

Simulation of the same checks
-----------------------------

``dv/formal_sim/tb_cbd_conservation.sv`` runs every wrapper in Verilator with random legal stimulus and
binds the same checks into them, written as concurrent assertions (``dv/formal_sim/cbd_conservation*_sva.sv``).
It runs 120 runs of 900 cycles each. Every run ends with a tail that lets the wrappers drain, so here the
"equal once drained" half of (a) and the frame checks of the chain are checked too. Local time starts near
the 56-bit wrap or a 40-bit epoch edge in half of the runs, one run in five floods a single link until
its FIFO overflows, and one in five makes W jump over a close point.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Link words
   * - ``formal_sim``
     - keep the link contract
   * - ``formal_sim_any_order``
     - in any order, so ``order`` and ``late`` are frequent

Both tests fail today on the sorter marker check, which trips in about one run in three.

What is not proved
------------------

- Exactly once. The bounded proofs show at most one outcome per single, and the ingress proof matches
  every output one for one, but no proof reaches a drained state. "Exactly once when drained" is checked
  in simulation only.
- The link between a word time at the port and the bank of its outcome over the whole chain. The chain
  proof has the frame checks switched off (``FRAME_CHECKS``), the merge and ingress proofs carry them,
  and the sorter proof shows the slot is passed on unchanged.
- The range bit when set. We check that an in-range event lands in its own frame and that no event lands
  in a flushing bank, but not that a range event really had its frame closed or not yet open.
- ``overflow``. The FIFO has 64 entries and no depth parameter, so no bounded proof fills it. Simulation
  covers it.
- Times beyond 2^15 ticks, the 56-bit wrap and epoch edges, all of them in simulation only.
- Arm, apply and stop, the delayed-window skips (``CNT_DELAY_SKIP``), statistics and records.
- The accountant, statistics, DMA and control, which are outside the cut.

Merge order and the release bound
---------------------------------

``formal/merge/cbd_merge.sby`` checks the merge at four links on a time base narrowed to 20 bits, which
it declares in its own copy of the package. ``order`` shows that singles leave in key order and that W
never decreases, ``count`` that no single is made up or released twice, and ``release`` that a single is
decided within 13 cycles, and leaves within 16, once every other link has handed its leaf a word at or
after its time. All three are bounded at depth 20 (``order`` and ``release`` with abc bmc3, ``count``
with smtbmc yices).

Prompt and delayed pairs
------------------------

``formal/sorter/cbd_sorter.sby`` checks the sorter at the formal sizes. ``pairs`` shows that no pair of
two tagged singles is counted both as prompt and as delayed, bounded at depth 19 with abc bmc3, and
``reach`` covers each kind of pair of those singles within the same depth.
