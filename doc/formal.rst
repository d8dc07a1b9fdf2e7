Formal proofs
=============

The proofs cover what simulation misses most easily in this block: a single that is lost or counted twice
on its way from a link port to its outcome counter, a merge that releases out of order or too late, and a
pair that is counted both as prompt and as delayed. Every proof runs in SymbiYosys at 4 links, a 4-entry
window and an 8-entry delay line (``NUM_LINKS`` = 4, ``WINDOW_DEPTH`` = 4, ``DELAY_DEPTH`` = 8). Most
are bounded model checks, so their depth is part of the result. Two are proofs by induction and hold in
traces of any length: no single is lost or duplicated in the ingress, and none in the merge.

Running the proofs
------------------

``make formal`` runs every task of every ``formal/*/*.sby`` from the repository root, each in its own
folder ``build/formal/<proof>/<task>``, with up to ``FORMAL_JOBS`` tasks at a time (4 by default). It
prints one line per task with the result, the mode and depth, and the wall and processor time, and then
the wall time of the whole run. It fails unless every task passes. A failed, undecided, broken or
timed-out task (``FORMAL_TIMEOUT``, 3600 s per task by default) fails the target. A task in
``mode prove`` is a proof by k-induction. Its ``depth`` is the length of the induction step, and the target
prints it as ``unbounded`` once it passes. A failed or undecided induction step ends as ``UNKNOWN``,
which fails the target like any other result. File paths in a ``.sby`` file are relative to the
repository root. One task can be run alone, for example:

.. code-block:: sh

   sby -f formal/conservation/cbd_conservation.sby merge

The whole target must finish within 15 minutes on 4 cores. The depths below were chosen for that
budget, which the last run met with 2 jobs (see Results). Near these depths every further step costs
about two to three times the solver time of the one before (``order`` and ``pairs``, for example), so
the budget rather than the design sets them.

Conservation
------------

The property is the one the interface specification promises for every single: it ends under exactly
one outcome in exactly one frame. Outcome events leave the chain at four places, so these are the ports
we watch.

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
event lands in exactly one frame. Its bank must belong to a frame that the accountant has not started to
flush, and an event without the range bit must land in the frame of its single's own time.

Drained means that the frame view has been running, that the sorter has taken an item whose watermark is
later than every single plus ``WINDOW``, and that no link word has arrived, all for the last 128 cycles
(``QUIET_CYCLES``). The wait must be long because W passing a window does not close it at once. The sorter
can hold a window close while pair records of that entry wait in the record queue, which sends one pair
per cycle, and the singles ahead of the watermark can wait for such a close as well. With a 32-cycle wait, ``a_outcomes_drained`` fired on runs that filled the queue under
``all`` although every outcome came a few cycles later. The sorter task uses the same wait.

What the proofs drive
~~~~~~~~~~~~~~~~~~~~~

The full top with its counter RAMs is far too large, so the proofs cut it after the sorter and replace
control and the accountant by free inputs, constrained to what those units may legally do.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Input
     - Constraint
   * - Link words
     - Built from free inputs. A word time is local time plus an offset of at most 2^17 units, so the
       nearest-epoch extension gives the time back exactly. After the first epoch word, a word in a new
       epoch goes out as an epoch word first. Reserved words and malformed epoch words are allowed. With
       the link contract (``IN_ORDER``) times never decrease and never lag local time by more than
       ``LATENESS``. Without it any order is allowed, so ``order`` and ``late`` occur
   * - Frame view
     - A stand-in for the accountant. The view runs from the second cycle after start, before the
       first word takes its slot, with B(0) = ``FRAME_START`` and free lengths of at least 512 ticks.
       ``closing`` rises 1 to 4 cycles after ``o_close_inserted``, the bank is flushed
       ``EVENT_DRAIN_CYCLES`` (24) cycles after the sorter lets the close marker out, and the view
       advances at any later cycle, at most twice
   * - Settings
     - Free within their register limits and held for the run. No arm and no stop
   * - Reset
     - In the first cycle only. Start comes at any later cycle

Next to the chain, each of the three units has a proof of its own, because the solver cannot relate a
word time at a link port to an event bank several units later. A stage proof drives its unit the way
the unit before it would.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Task
     - Cut and sizes
     - Checks
   * - ``chain``
     - ingress x4, merge and sorter, 4 words per link, any order
     - (a) per module and per stage, outcome codes on every port, the close handshake, no event in a
       flushing bank
   * - ``sorter``
     - sorter, 8 singles in a stream that keeps the merge output rules (W never decreases, no single
       below it, close markers as the root sends them)
     - (a) per module and per slot, so every outcome also carries the slot of its single, the outcome
       codes, and the close marker leaving (``o_marker_valid``) only after the outcomes of every single
       of its frame
   * - ``merge``
     - merge, 4 items per link in time order per link, silent links, sorter ready free
     - (a) per module (a release or ``late``), a released single without the range bit carries the bank
       of its own frame, in-range late events per frame, one close marker per frame carrying the
       published W
   * - ``ingress``
     - one ingress, 6 words, any order
     - every output single equals the next single taken in order, every order drop and dead-tick event
       matches the next one expected with the bank of its own frame, outputs in time order, no event in
       a flushing bank
   * - ``ingress_mark``
     - one ingress, 6 words, any order
     - by induction, a marked single is in exactly one place until it leaves, and leaves once (see
       below)
   * - ``*_reach``
     - as the task of the same cut
     - covers showing that the events those checks are about do occur within the depth
   * - ``ingress_drain_reach``
     - as ``ingress``
     - a cover of the drained state after traffic, with every expected output out and no single left
       inside the ingress

The sorter task sends the close marker of frame k the way the root does. W stops at the close point
B(k+1) + the close delay until the marker has gone in, and it reaches the close point on an item of its
own just before the marker. The slot of every single follows from its time (bank k[0] below B(k+1), the
other bank above), with a free range bit. Singles of frame k+1 can be ahead of the marker with their
windows still open, and their outcomes count in the other bank, so the marker check covers only the
singles whose slot carries the bank of the closing frame. Frames are longer than the close delay, as they
are in the block, so no single of frame k+2 comes before the marker of frame k.

Every task keeps all times within 2^15 ticks (local time starts between 2^12 and 2^13 ticks, and frame
lengths stay below 2^12 ticks). These tasks keep the 56-bit types of the block and narrow the values
instead. The 56-bit wrap and the 40-bit epoch edge are left to simulation.

Merge order and the release bound
---------------------------------

``formal/merge/cbd_merge.sby`` checks the merge at four links. ``order`` shows that singles leave in key
order, that each single leaves with a W at or after its own time, and that W never decreases. ``count``
shows that no single is made up or released twice. ``release`` shows that once ``o_wmark`` has passed a
single its leaf has taken, the root decides on it (a release or a ``late`` event) within 18 cycles, the
leaf latency of 12 plus 6, with the sorter ready, no arm, no stop and no silent link. ``mark`` proves
by induction what ``count`` checks to depth 20 (see Proofs by induction), and ``mark_reach`` covers the
marked single leaving as a release and as a late event.

The release check waits until W has been past the single for 16 cycles, so it is first checked in step 20,
for a single taken behind W. A single taken at or ahead of W needs more. W moves only to the head of the
tree, so it cannot pass such a single before the root has decided on it, and the check would first come
near step 30, far beyond the time budget of ``make formal``. ``release_ahead`` instead checks the stronger
rule that W passes such a single only once it is decided. That check sits in the cycle W passes, which is
step 14 at the earliest. ``release_reach`` covers both checks: a single taken behind W and passed for 16
cycles in step 20, and W passing a single taken ahead of it in step 14. In a scratch copy with each
assertion replaced by ``assert (1'b0)``, ``release`` fails in step 20 and ``release_ahead`` in step 14, so
both checks are made within their depths.

The root never moves W to local time minus 6 ticks or beyond (the interface specification, Merge order
and the watermark). Local time in the release tasks starts anywhere in the window of the driven times and
counts on from there, so the hold keeps heads in some traces and nothing in others. Held in the window
for the whole depth, local time would keep W in the lower part of it.

The architecture gives the release bound for a single with nothing holding it. A late single can queue in
the root behind a head that the hold keeps, and it can then wait longer than 18 cycles. No trace within
the depth exceeds the bound, and the tasks make no assumption to rule this case out, because a link may
stamp its words ahead of local time. Should a deeper run find such a trace, the tasks need the condition
that the hold keeps nothing, which holds when every word offered is stamped more than 7 ticks behind
local time.

To reach depth 20 within the budget, these tasks define ``CBD_NARROW_TIME``, which narrows the time
base of ``cbd_pkg`` for them. The merge RTL is the same as in the block.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Constant
     - Block
     - Merge proofs
   * - ``TIME_W``
     - 56
     - 16
   * - ``SUBTICK_W``
     - 7
     - 2
   * - ``KEY_TIME_W``
     - 32
     - 8
   * - ``LATENESS_W``
     - 16
     - 4
   * - ``CLOSE_DELAY`` (units)
     - 33792
     - 9
   * - ``AHEAD_LIMIT`` (units)
     - 2^30
     - 2^6

The clamp follows the key width, so its relation to the keys is the one of the block. Every time these
tasks drive lies within 2^6 units of ``FRAME_START``, which is 32 units below the 16-bit wrap, so times
on both sides of the wrap occur. Local time in the release tasks is the exception. It starts in that
window and runs up to 23 ticks past it.

Proofs by induction
-------------------

Two properties hold in traces of any length: the ingress and the merge neither lose nor duplicate a
single. Counting every single inside the ingress was the first attempt, but with a sum over the 64
entries of the FIFO RAM the induction step ran for more than five minutes with both yices and bitwuzla
without an answer, and we stopped it. So both proofs follow one marked single instead. The mark is a
crystal number (all ones), and at most one taken single carries it. Neither unit looks at the crystal,
so the marked single stands for any single. Once it is taken it must sit in exactly one place of the
unit until it leaves, and it may leave only once. Drops and late events carry no crystal, so the
wrapper follows the marked single along those paths itself, by mirroring the control of the unit.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Task
     - Cut
     - Places of the marked single
   * - conservation ``ingress_mark``
     - one ingress, 6 words in any order, times as in ``ingress``
     - the five order check stages, the park slot, the FIFO RAM (followed by its address), the read
       register, the output queue, the drop register, the four held drops and the three release
       stages
   * - merge ``mark``
     - the merge at 4 links on the narrowed time base, the mark on any link
     - the four leaf queues, every node queue, the root input queue, both compare stages, the decision
       queue, the two stages after the decision, the output queue and the event register

Both are 1-inductive. The step may start from any state that passes the assertions, so the units carry
the invariants below, which rule out states they cannot reach. Each sits at the end of its module and
is written once as a signal. Simulation checks it as a concurrent assertion. The two induction tasks
define ``CBD_INVARIANTS`` and check it as an immediate assertion, which holds in the same cycle and so
serves the induction step directly. The bounded tasks leave them out to keep their cost. Note that the
proof front end (yosys-slang) defines ``SYNTHESIS``, so the older ``ifndef SYNTHESIS`` assertions of
the modules are not part of any proof, and their ``disable iff`` and implication forms would not be
accepted by it either.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Module
     - Assertion
     - Invariant
   * - ``cbd_fifo``
     - ``a_count_bounded``
     - the count is at most ``DEPTH``, ``o_valid`` is set exactly when the count is not zero, and
       ``o_ready`` is low when the queue is full
   * - ``cbd_fifo``
     - ``a_pointer_distance``
     - the write pointer is the read pointer plus the count, modulo ``DEPTH``
   * - ``cbd_link_ingress``
     - ``a_fifo_state``
     - the same for the FIFO RAM, with ``full_r`` set exactly when it is full
   * - ``cbd_link_ingress``
     - ``a_output_state``
     - a RAM read in flight always finds room in the output queue
   * - ``cbd_link_ingress``
     - ``a_held_kinds``
     - the park slots hold a single and a heartbeat
   * - ``cbd_link_ingress``
     - ``a_candidate_held``
     - the scanned held drop is still held
   * - ``cbd_link_ingress``
     - ``a_release_gap``
     - a released drop travels in a gap of the order check pipeline, so it never meets a drop of its
       own at resolve
   * - ``cbd_merge_leaf``
     - ``a_queue_state``
     - at most four entries, ready only with room, judged entries within the queue
   * - ``cbd_merge_leaf``
     - ``a_stages_state``
     - the entries judged in the current generation are exactly those in the two compare stages, in
       order from the head, and a stale stage never follows a current one
   * - ``cbd_merge_node``
     - ``a_queue_state``
     - at most two entries per side, ready only with room, and ready for a light item only with room
       or a bound at the tail
   * - ``cbd_merge_root``
     - ``a_decide_state``
     - the decision queue has room whenever it takes an item
   * - ``cbd_merge_root``
     - ``a_output_credit``
     - the output queue and the two stages after the decision never hold more than its four entries,
       and no decision is both a release and a late event

The induction shows that nothing is lost or duplicated. It does not show that a single leaves at all.
``ingress_drain_reach`` shows a drained ingress after traffic (36 cycles, ``QUIET_CYCLES`` = 32), which
no bounded check reaches, and ``ingress_mark_reach`` and merge ``mark_reach`` show the marked single
leaving both ways: as an item and as a held drop in the ingress, as a release and as a late event in the
merge.

The other tasks stay bounded. As a proof of depth 1, merge ``order`` fails at once on its window
lemmas, which are clocked assertions and so are checked a cycle late. Closing it would take them as
immediate assertions, further lemmas for the leaf queues and for the bounds the leaves derive from W,
and order relations along every queue. An induction run of sorter ``pairs`` at depth 8, without
invariants of its own, had no answer after ten minutes and was stopped.

Prompt and delayed pairs
------------------------

``formal/sorter/cbd_sorter.sby`` checks the sorter at the formal sizes. ``pairs`` shows that no pair of
two tagged singles is counted both as prompt and as delayed, and ``reach`` covers each kind of pair of
those singles within the same depth. Settings change between runs through apply markers, with ``DELAY``
always above ``WINDOW``, and times start just below the 56-bit wrap.

Results
-------

Every task passes. For a bounded task a depth of N means N cycles from reset, so a check holds in every
trace of N cycles. For the two induction tasks the depth is the length of the induction step, and the
property holds in every trace. The times are those of one ``make formal`` run with 2 jobs
(``FORMAL_JOBS=2``) on a shared 8-core machine at a load average between 2 and 10. The whole run took
665 s of wall time and the 20 tasks 1338 s of processor time. Separate runs of every task at a load
average near 20, two at a time, took 1468 s of processor time in all, with the conservation ``sorter``
task the longest at 366 s. The last column gives the wall time of each reach task.

.. list-table::
   :header-rows: 1
   :widths: 20 13 7 8 10 42

   * - Task
     - Engine
     - Depth
     - Wall (s)
     - Processor (s)
     - Reached within the depth
   * - conservation ``chain``
     - abc bmc3
     - 15
     - 78
     - 94
     - order drops from step 10 (``chain_reach``, smtbmc bitwuzla, 45 s). No late or sorter outcome
   * - conservation ``sorter``
     - smtbmc yices
     - 15
     - 306
     - 306
     - arrival outcome at step 10, close marker out at 12, close outcome at 14 (``sorter_reach``,
       smtbmc bitwuzla, 123 s)
   * - conservation ``merge``
     - abc bmc3
     - 17
     - 91
     - 96
     - close marker at step 14, in-range release at 16 (``merge_reach``, smtbmc yices, 166 s). No
       late event
   * - conservation ``ingress``
     - abc bmc3
     - 16
     - 135
     - 137
     - dead ticks at step 9, order drop at 10, a single out at 11 (``ingress_reach``, smtbmc
       bitwuzla, 6 s). A drained ingress after traffic at step 36 (``ingress_drain_reach``, btor
       btormc, depth 40, 16 s)
   * - conservation ``ingress_mark``
     - smtbmc bitwuzla
     - 1 (induction)
     - 14
     - 14
     - the marked single out as an item at step 11 and as a held drop at 15 (``ingress_mark_reach``,
       btor btormc, depth 16, 4 s)
   * - merge ``order``
     - abc bmc3
     - 20
     - 53
     - 54
     - no cover task
   * - merge ``count``
     - smtbmc yices
     - 20
     - 25
     - 25
     - no cover task
   * - merge ``release``
     - abc bmc3
     - 24
     - 17
     - 18
     - a single taken behind W and passed for 16 cycles at step 20, first check of the bound
       (``release_reach``, btor btormc, depth 24, 36 s)
   * - merge ``release_ahead``
     - abc bmc3
     - 15
     - 87
     - 85
     - W passing a single taken ahead of it at step 14, its only checked step (``release_reach``)
   * - merge ``mark``
     - smtbmc bitwuzla
     - 1 (induction)
     - 3
     - 4
     - the marked single released and counted late, both at step 15 (``mark_reach``, btor btormc,
       depth 20, 8 s)
   * - sorter ``pairs``
     - abc bmc3
     - 18
     - 62
     - 63
     - a prompt and a delayed pair of the tagged singles, both at step 11 (``reach``, smtbmc yices,
       34 s)


Simulation of the same checks
-----------------------------

``dv/formal_sim/tb_cbd_conservation.sv`` runs every conservation wrapper in Verilator with random legal
stimulus and binds the same checks into them, written as concurrent assertions
(``dv/formal_sim/cbd_conservation*_sva.sv``). It also binds the order and count checks of the merge
proofs into every ``cbd_merge`` it contains (``dv/formal_sim/cbd_merge_order_sva.sv``). Each test makes
120 runs of 2,000 cycles. Every run ends with a tail of 1,400 cycles that lets the wrappers drain, so here
the "equal once drained" half of (a) and the frame checks on the whole chain are checked as well. The tail
is that long because W stays behind local time, which must pass the far heartbeats first. Its last 1,100
cycles draw from their own generator, so every run keeps the stimulus it had with the shorter tail. Local time starts near
the 56-bit wrap or a 40-bit epoch edge in half of the runs, one run in five floods a single link until
its FIFO overflows, and one in five puts B(1) just after the tail so that W jumps over the close point of
frame 0. One run in ten (a queue run) pairs every single under ``all`` with the widest window and every
pair accepted, and ends each link on a heartbeat far ahead. W then passes every window while the record
queue is full, so the sorter holds closes for it. Each test prints the longest time an outcome was still
missing after W had passed and the links had gone quiet (65 cycles in ``formal_sim``), which must stay
below the drained wait.

After the random runs, each test makes one directed straddle run through the sorter wrapper with the
widest window. A single of frame 0 is placed 16 units before B(1), and a single of frame 1 is placed 16
units before the close point, just ahead of the close marker of frame 0. The marker must leave after the
outcome of the first single. It leaves while the window of the second single is still open, and the run
fails unless that happens. The second outcome comes later and counts in the bank of frame 1, so
``a_before_marker`` applies only to the slots that carry the bank of the closing frame, as the proof
does. Without that condition the check fails in the straddle run, and it failed at seed 196, where a
single of frame 1 lay 282 units before the close point with a 705-unit window.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Link words
   * - ``formal_sim``
     - keep the link contract
   * - ``formal_sim_seed6``, ``formal_sim_seed13``, ``formal_sim_seed35``, ``formal_sim_seed196``
     - keep the link contract, with other random streams (``+verilator+seed+N``)
   * - ``formal_sim_any_order``
     - in any order, so ``order`` and ``late`` are frequent
   * - ``formal_sim_any_order_long``
     - in any order, with 1,100 more tail cycles from the shared generator (``+run_cycles=2000
       +tail_cycles=1400``), so that every later run draws another stream

Every proof property except the ``release_ahead`` rule also runs as a concurrent assertion in a test of
``make test``. The induction invariants of the units are concurrent assertions in the modules themselves,
so every test that contains one of these modules checks them, the top-level scenarios included. The
wrapper checks of the two induction proofs are not simulated as such, because random stimulus cannot keep
a crystal unique. Instead the ingress wrapper counts every single inside the ingress in simulation
(``a_accounted``), which is the same property for all singles at once.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Proof task
     - Test
     - Assertions
   * - ``chain``
     - ``formal_sim``, ``formal_sim_any_order``
     - ``cbd_conservation_sva``, bound into ``formal_cbd_conservation``
   * - ``sorter``
     - ``formal_sim``, ``formal_sim_any_order``
     - ``cbd_conservation_sorter_sva`` (``a_bounded``, ``a_complete``, ``a_codes``, ``a_marker``,
       ``a_before_marker``)
   * - ``merge``
     - ``formal_sim``, ``formal_sim_any_order``
     - ``cbd_conservation_merge_sva``
   * - ``ingress``
     - ``formal_sim``, ``formal_sim_any_order``
     - ``cbd_conservation_ingress_sva``
   * - ``ingress_mark``
     - ``formal_sim``, ``formal_sim_any_order``
     - ``a_accounted`` and ``a_idle`` in ``cbd_conservation_ingress_sva``, and the invariants of
       ``cbd_link_ingress`` and ``cbd_fifo``
   * - merge ``mark``
     - ``formal_sim``, ``formal_sim_any_order``, ``merge``, ``merge_leaf``, ``merge_node``
     - ``a_nothing_made_up`` in ``cbd_merge_order_sva``, and the invariants of the merge modules and
       ``cbd_fifo``
   * - merge ``order``
     - ``formal_sim``, ``formal_sim_any_order``, ``merge``
     - ``cbd_merge_order_sva`` (``a_singles_in_key_order``, ``a_single_wmark_covers_it``,
       ``a_item_wmark_never_decreases``, ``a_wmark_never_decreases``), and all but the third in the
       merge unit testbench
   * - merge ``count``
     - ``formal_sim``, ``formal_sim_any_order``, ``merge``
     - ``cbd_merge_order_sva`` (``a_nothing_made_up``), and ``a_nothing_made_up`` in the merge unit
       testbench
   * - merge ``release``
     - ``merge``
     - ``a_late_within_bound`` in the merge unit testbench, with the same rule of the leaf latency
       plus 6 cycles (21 cycles at its 32 links)
   * - sorter ``pairs``
     - ``sorter_pairs``
     - ``a_not_prompt_and_delayed`` in ``formal_cbd_sorter``, simulated by
       ``formal/sorter/sim_formal_cbd_sorter.sv``

What is not proved
------------------

- Exactly once. In the ingress and the merge no single is lost or duplicated in any trace, but no
  proof shows that a single leaves at all, and across the sorter and the whole chain the bounded proofs
  show at most one outcome per single. No check of a drained state reaches it. "Equal once drained" is
  checked in simulation only, and ``ingress_drain_reach`` only shows that a drained ingress is
  reachable.
- Late singles and the sorter outcomes on the whole chain. Within the chain depth only order drops
  occur, and no late event occurs within the merge depth. Both are covered in simulation.
- The link between a word time at the port and the bank of its outcome across units. The chain proof
  runs with its frame checks off (``FRAME_CHECKS``), and the merge and ingress proofs carry them for
  their own unit.
- The range bit when it is set. We check that an in-range event lands in its own frame and that no event
  lands in a flushing bank, but not that a range event really had its frame closed or not yet open.
- ``overflow``. The FIFO has 64 entries and no depth parameter, so no bounded proof fills it. Simulation
  covers it.
- Times beyond 2^15 ticks, the 56-bit wrap and epoch edges, which are left to simulation.
- The merge at 56 bits. The merge tasks run on the narrowed time base described above, and the block's
  widths are only simulated (the ``merge`` unit test and the conservation tests).
- The release bound with a silent link, an arm or a stop, which ``release`` rules out.
- The release bound for a late single queued behind a head that the local-time hold keeps, beyond the
  depth. The architecture does not give the bound for that case.
- The release bound once the merge has filled. ``release`` checks it in steps 20 to 23 only and
  ``release_ahead`` in step 14 only, so both check singles taken in the first cycles after the start,
  while the queues of the merge are still nearly empty.
- Anything beyond the depth of each bounded task. A bounded proof says nothing about longer traces,
  which only the simulation above reaches. ``ingress_mark`` and merge ``mark`` are the exceptions.
- The one-for-one match of the ingress outputs (contents and order), the merge order and the release
  bound, and the prompt and delayed pairs, which stay bounded.
- Arm, apply and stop, the delayed-window skips (``CNT_DELAY_SKIP``), statistics and records, and the
  accountant, statistics unit, DMA and control, which lie outside the cut.
