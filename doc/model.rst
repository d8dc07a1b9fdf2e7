Murphi models of the merge
==========================

The watermark merge is the one place where the block's correctness rests on a protocol rather than on a
datapath, so we check it with two small Murphi models. The first model follows the watermark protocol one
message at a time: link words, silence, lagging and revival, leaf offers, the root, W travelling back to
the leaves, and the stop. The second follows the leaf, node and root pipeline cycle by cycle, because that
pipeline reads W at the leaves and writes it at the root a few cycles later. Both run under rumur at the
smallest size where two links can collide, with times scaled down to a few ticks.

The models found the rules that the interface specification now carries for lagging links, the stop
and the clamp of bounds, and one fault that is still open (a late single and a clamped bound leave the
node compare window, see below). Both models carry the changed rules, and ``model/run.sh`` reproduces
each counterexample by switching its change off.

Running the models
------------------

``make model`` runs ``model/run.sh``. It needs the Debian package ``rumur``. The script generates each
configuration into ``build/model``, has rumur build a single-threaded verifier, compiles it with
``cc -O2 -mcx16``, runs it for at most five minutes and prints one line per configuration and a final
``N passed, N failed``. An argument keeps only the configurations whose name contains it, for example
``model/run.sh merge_pipe``. A configuration either has to finish with no error, or has to fail with the
named property after the change shown. A run that does not finish, or that fails any other way, is a
failure. Every idle field is undefined, so states that differ only in stale data are merged. The whole
script took 16 minutes on one core.

.. list-table:: Configurations and results (``make model``, one thread)
   :header-rows: 1

   * - Configuration
     - Change
     - Expected result
     - States
     - Time
   * - ``watermark``
     - none
     - no error
     - 1,308,131
     - 117 s
   * - ``watermark_lagging_link``
     - ``LAGGING_BOUND`` false
     - watermark held back past the silence timeout
     - 247,028
     - 10 s
   * - ``watermark_stop_bound``
     - ``STOP_DRAIN`` false, ``TIME_LAST`` 2
     - merge drains after stop (liveness)
     - 249,596
     - 26 s
   * - ``watermark_late_silent_bound``
     - ``SILENT_SHIFT`` 1
     - single from a link within its contract was not released
     - 4,960
     - 0 s
   * - ``watermark_stop_far_wait``
     - ``STOP_FAR_TOKEN`` false, ``LEAD`` 2, ``TIME_LAST`` 3
     - merge drains after stop (liveness)
     - 1,274,123
     - 113 s
   * - ``watermark_stop_far_early``
     - ``CLAMP`` 2
     - far single at a stop lies before the stop time
     - 159,887
     - 6 s
   * - ``merge_pipe_d2``
     - D = 2
     - no error
     - 4,731,740
     - 65 s
   * - ``merge_pipe_d3``
     - D = 3
     - no error
     - 5,538,716
     - 69 s
   * - ``merge_pipe_stop``
     - ``BEHIND`` 0, ``AHEAD`` 3
     - no error
     - 5,789,217
     - 92 s
   * - ``merge_pipe_unclamped_bounds``
     - ``CLAMP_BOUNDS`` false
     - node compares keys a half window or more apart
     - 1,124,503
     - 17 s
   * - ``merge_pipe_full_ahead_limit``
     - ``AHEAD_LIMIT`` = ``CLAMP``
     - node compares keys a half window or more apart
     - 3,049,288
     - 40 s
   * - ``merge_pipe_release_tight``
     - ``RELEASE_BOUND`` 5
     - single not released within the bound
     - 3,434,149
     - 50 s
   * - ``merge_pipe_hold_tight``
     - ``HOLD_BOUND`` 6
     - watermark trails local time past the hold bound
     - 1,605,404
     - 26 s
   * - ``merge_pipe_late_silent_bound``
     - ``SILENT_SHIFT`` 1
     - single from a link within its contract was late
     - 249,276
     - 3 s
   * - ``merge_pipe_stop_far_wait``
     - ``STOP_FAR_TOKEN`` false, ``BEHIND`` 0, ``AHEAD`` 3
     - merge did not drain after stop
     - 7,171,213
     - 120 s

A failing configuration stops at its first error, so its state count is the part explored up to there.
The ``SILENT_SHIFT`` runs move the silent bound one tick later than the rule allows. They show that both
models reach the revival boundary, where a revived word is exactly ``LATENESS`` behind local time.

Scaling
-------

One model time unit stands for one tick, and keys are (time, link) packed as time x 2 + link, so equal
times order by link as in the RTL. ``CLAMP`` stands for the 2^31-unit window of the 37-bit tree keys.
Neither model wraps time, so every run is bounded instead.

The sizes must keep the ordering of the full-scale numbers where a rule depends on it. At full scale W
trails local time by at most ``LATENESS`` + ``SILENT_TIMEOUT`` + 8 ticks, which is under 2^20 + 2^16 + 8
ticks and far below the 2^24 ticks of the window. So a single that waits for being too far ahead always
lies after the stop time. The watermark model keeps that order (``CLAMP`` 3 against a lag of at most 3
ticks as a leaf sees it) and checks it. The pipeline model cannot, because its pipeline alone delays W by
several ticks against a ``CLAMP`` of 4. It lets a far single before the stop time wait, as it would while
running, and the watermark model covers the rule. The interface specification states the rule with its
margin, and the merge asserts it at full scale (``a_far_single_after_stop``) in every simulation that
includes the merge. The rule matters because the root counts such a single by its own time, so one before
the stop time would be counted ``late`` instead of getting its own outcome.

The close delay is scaled to 0, so the close point of the last frame is the stop time and a single one
tick after the stop already lies past it.

Watermark protocol model
------------------------

``model/cbd_watermark.m`` has two links. Link 0 keeps the link contract and sends one single and one
heartbeat. Link 1 may break it and sends two singles and one heartbeat at any time from 0 up to local time
plus ``LEAD``, in any order, so it produces order errors, words older than local time - ``LATENESS`` and
words that revive it after silence. Local time runs from 0 to 5 ticks, with ``LATENESS`` 1, ``LEAD`` 1,
``SILENT_TIMEOUT`` 1 and ``CLAMP`` 3.

Each link has an ingress (order check, silence timer, lag timer, FIFO) and a leaf. The leaf takes the FIFO
head and turns a single into an item or a late token, keeps a single that is too far ahead, and otherwise
shows the root a fresh bound. The root takes the smallest offer once every leaf has one, as the tree
would. A leaf's view of W lags the root's by any amount, so every delay D is covered. The silence timer
may expire at any time from one tick after the link's last word up to ``SILENT_TIMEOUT``, and never while
the FIFO holds a word. The lag timer counts the ticks in which the link's latest accepted time is earlier
than local time - ``LATENESS``, and the link may start lagging at any count from one up to
``SILENT_TIMEOUT``. A lagging leaf offers the silent bound, and only a word no earlier than local time -
``LATENESS`` ends lagging.

At a stop no more words come, and every leaf offers end of stream once its FIFO is empty. The root raises
W to the stop bound (stop time + close delay + 1) when every leaf has ended. Until then a bound past the
close point leaves W alone, and a single past it is counted without being released. A single that waits
for being too far ahead stops waiting at once and is counted in the last frame, and the model checks that
it lies at or after the stop time.

Time is coarse. A new word, a silence or a stop only happens when the merge has done all it can, and local
time only moves once, in addition, every leaf has seen the current W. A tick therefore stands for a stretch
of time that is long against the pipeline, and races inside the pipeline are left to the second model.

The model checks the following:

* A released single is never below an earlier one, and W never goes back (the root checks both).
* Every single is released, counted (``order``, ``late`` or past the close point) or still in flight, and
  none is released or counted twice.
* A single from a link that has kept the contract so far is released or counted at the stop, never
  counted ``order`` or ``late``.
* A leaf never sees a W the root has not published. While running, W stays at or below (local time +
  ``LEAD``, highest link), which holds as long as one link keeps the contract.
* Whenever local time moves, W is at least (local time - ``LATENESS`` - ``SILENT_TIMEOUT``, link 0). This
  is the property that a link whose words are rejected or fall behind cannot hold W for the others.
* A single that is too far ahead at a stop lies at or after the stop time.
* After a stop the merge can always drain, which rumur checks as a liveness property, and no state is
  stuck.

It leaves out outcome counters (a single only records that it has an outcome), the frame a single is
counted in, FIFO overflow (the FIFO holds every word a link can send), holding registers, epoch and
malformed words, frames and markers other than the last close point, the tree shape and its queues, link
disable and a change of ``LATENESS`` while running. A faulty link never leads local time by more than
``LEAD``. Three links ran past five minutes even with fewer words and a shorter run, so the model stays at
two.

Merge pipeline model
--------------------

``model/cbd_merge_pipe.m`` has two leaves, one node and the root, and one rule step is one clock cycle.
Link 0 keeps the contract and sends two singles and a heartbeat, each stamped between local time -
``LATENESS`` and local time. Link 1 sends one single and one heartbeat, stamped from ``BEHIND`` ticks
before its contract up to ``AHEAD`` ticks after local time, in order. The run lasts 7 cycles of traffic
and then stops and drains. ``LATENESS`` is 1, ``LEAD`` 0, ``SILENT_TIMEOUT`` 2 cycles, ``CLAMP`` 4 and
``AHEAD_LIMIT`` 2. The default has ``BEHIND`` 1 and ``AHEAD`` 0, so link 1 can lag, and
``merge_pipe_stop`` has ``BEHIND`` 0 and ``AHEAD`` 3, so link 1 can send singles past the close point and
singles too far ahead at the stop.

.. list-table:: Pipeline stages in the model
   :header-rows: 1

   * - Stage
     - Behaviour
   * - Ingress
     - A word is written to a 2-entry FIFO and can be read in the next cycle. An accepted word clears the
       silent flag and restarts the timer in the cycle it arrives, and a timely one ends lagging. The lag
       count grows in every cycle that ends with the link's latest time behind and the link not silent.
   * - Leaf
     - Computes its offer from the FIFO head, W_seen, the silent and lagging flags and local time, and
       pushes it into the node queue. A single needs a free entry. A bound, late token or end of stream
       also goes in when the tail entry is a bound, which it replaces.
   * - Node queue
     - Two entries per node input. Room and the replace condition are taken from the start of the cycle,
       as the RTL registers them.
   * - Node
     - Forwards the smaller head into its output register once both inputs have a head and the register
       is free. An end of stream goes only when both heads have ended.
   * - Root
     - Takes the node register when its own output register is free or being emptied. A bound that raises
       W makes a beat carrying only W. A single leaves with the W published with it. A single or late
       token below W is counted late.
   * - W feedback
     - W_seen is the published W of D cycles ago, through D registers.
   * - Sorter
     - Accepts the root's output register when ready. Ready may be low in up to two cycles of a run.

At a stop the leaves offer end of stream once their FIFOs are empty, and the rules at the root are those
of the first model: bounds past the close point leave W alone, singles past it are counted, and the end
of both streams raises W to the stop bound. A single at or after the stop time that is ``AHEAD_LIMIT`` or
more ahead of W_seen goes to the root as a late token, which counts it.

On top of the protocol properties that apply here (order, nothing lost or duplicated, no single from a
link within its contract late at the leaf or at the root) the pipeline model checks the following:

* The sorter never receives a single below a W it has already received, and W at the sorter never goes
  back.
* The node never compares two keys ``CLAMP`` or more apart, since the 37-bit modular compare is only
  exact inside that window.
* Release bound. A single within its contract is due once it has left its leaf and the other leaf offers
  a key above it. From then on it reaches the sorter within 6 cycles in which the sorter is ready. With
  the bound set to 5 the model finds a case, so 6 is exact for one node.
* Hold bound. While running, W is at most 7 ticks behind local time plus one tick for every stall cycle
  so far. With 6 the model finds a case, so 7 is exact for this pipeline.
* Before every stream has ended, W never passes the close point of the last frame.
* When the end of both streams reaches the root, every single has its outcome and the FIFOs are empty.
* After the stop the merge drains within 30 ready cycles. This is a progress check only, because the
  number depends on the scaled ``AHEAD_LIMIT``.

The worst release case has three entries ahead of the single in the two node queues. Those go first, one
per cycle, and the single then needs one cycle into the node register, one into the root output register
and one for the sorter to take it. The bound is the same for D = 2 and D = 3, because W only decides when
a single becomes due and not how fast it moves afterwards.

The hold bound covers ``LATENESS``, ``SILENT_TIMEOUT`` and the delay of the pipeline. Note that
clearing ``LAGGING_BOUND`` still meets it at this size, even with a second heartbeat on link 1. A run of 7
cycles is too short for a link that falls behind to hold W longer than the pipeline does anyway, so the
lagging counterexample comes from the first model only.

The model leaves out order errors (model one covers them), more than two stall cycles per run, FIFO RAM
read latency beyond one cycle, the leaf's own 4-entry queue with its two compare stages and replay, the
root's input queue, compare stages, decision queue and 4-entry output FIFO, frames, markers other than the
last close point, apply, and time wrap. Its release and hold numbers therefore hold for its own
one-stage leaf and root, and a deeper tree or the RTL's longer stages state their own.

Decisions the models make
-------------------------

The specification left these points open. The models take them as follows, and the RTL should match.

* On equal keys a node and the root take a single or late token before a bound, then the lower link. The
  other order also passes model one, so it is a choice, not a requirement.
* A bound carries the key (time, own link). The clamped bound for a waiting single is (W_seen time +
  ``AHEAD_LIMIT`` - 1, highest link), and a late token carries W_seen as its key.
* A heartbeat leaves the FIFO when the leaf offers it. Afterwards an idle, non-silent leaf offers the
  larger of (the link's latest accepted time, own link) and W_seen.
* Anything but a single replaces a bound at the tail of a node queue, and an end of stream is never
  replaced.
* The root takes nothing from the tree while its output register holds a beat the sorter has not taken.
  This is what keeps W behind the singles it covers, because W cannot move while a single waits.
* The silent flag is cleared in the cycle a word is accepted. The leaf must never offer the silent bound in
  a cycle after a word was accepted, even if that word has not yet reached the FIFO read port, or the bound
  can overtake the word.
* A lagging leaf offers the silent bound only when the link's FIFO and the leaf are both empty. The RTL
  does not follow this one. Its leaf sees only the word the ingress presents, so it offers the silent
  bound as soon as the leaf is empty. The bound can then pass a single still in the FIFO, which the leaf
  or the root counts ``late``, as the specification says for lagging links. Nothing is lost or
  reordered, and the ``lagging near`` phase of the merge unit test drives exactly this case.
* A late token never raises W. The root checks that its key is not above the published W.
* In the last frame a bound past the close point is dropped and leaves W alone.

Counterexamples and the tests they call for
-------------------------------------------

A lagging link holds W
~~~~~~~~~~~~~~~~~~~~~~

Model case (``watermark_lagging_link``, as one run reported it). Link 1 sends a single at time 1 while
local time is 3, and a heartbeat at time 1 while local time is 4. Both are in order, so both are accepted,
and each restarts the silence timer although it is older than local time - ``LATENESS``. Link 1's leaf keeps
offering W_seen, and W stays at (1, link 1) while local time moves on.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Seen with the old rule
   * - ``lagging_link`` (top level), lagging phase of the merge unit test
     - Link 1's clock has stopped. Every 1,000 cycles it sends a heartbeat with the time of its first one,
       which soon falls below local time - ``LATENESS``. Link 0 sends singles at local time.
     - Link 1 lags ``SILENT_TIMEOUT`` cycles after its bound fell behind, and stays lagging. W follows
       the silent bound, link 0's singles are released, none is lost.
     - Every heartbeat restarts link 1's timer, W stops at the stale time, and link 0's FIFO overflows.

Rule change. A link whose latest accepted time stays earlier than local time - ``LATENESS`` for
``SILENT_TIMEOUT`` is lagging, and its leaf offers the silent bound as if the link were silent. The
interface specification gives the exact rule.

A stop bound strands singles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Model case (``watermark_stop_bound``, as one run reported it). At local time 2, link 1 has a single at time
3 in its FIFO (it leads local time by one tick) and the acquisition stops. Leaf 0 offers the stop bound (2,
link 0) every cycle, the root takes it every time, and the single never leaves.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Seen with the old rule
   * - ``stop_rerun`` (top level), stop phase of the merge unit test
     - Singles stamped after the stop time are taken in the last cycles before ``ENABLE`` is cleared: one
       before the close point of the last frame, one past it and one too far ahead for its leaf. A second
       run follows.
     - The stop completes, and all three are counted ``range`` in the last frame before its close marker.
       The second run starts with an empty merge.
     - The root takes the other leaves' stop bounds, the two later singles stay in the merge and are
       counted nowhere, and the stop never completes when a single is too far ahead.

Rule change. At a stop, each leaf offers end of stream once its FIFO and holding registers are empty, and
the root raises W to the stop bound when every stream has ended. Singles at or after the stop time are
counted ``range`` in the last frame.

A far single waits forever at a stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Model case (``merge_pipe_stop_far_wait``, as one run reported it). The run stops at time 1 while link 1's
single at time 3 waits in its FIFO, two ticks ahead of W_seen. Its leaf offers the clamped bound (2, link
1), which lies past the close point, so the root drops it and W stays at (1, link 1). The single never
comes within the limit, and the merge does not drain. ``watermark_stop_far_wait`` shows the same as a
liveness failure.

This case is the reason for the rule that a single too far ahead stops waiting once the last frame is set
and is counted by the root. The ``stop_rerun`` stimulus above asks for such a single as its third one.
The description of that test in the verification document does not mention a single too far ahead, so
that part may still be missing.

Unclamped bounds leave the compare window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Model case (``merge_pipe_unclamped_bounds``, as one run reported it). During a sorter stall W_seen is
still 0 when link 0 goes silent at local time 5. Its silent bound (4, link 0) reaches the node against
link 1's single at time 0, a full window apart. Only singles were clamped, so nothing stopped a bound from
leaving the window. At full scale the plain trigger
is a heartbeat, since an epoch that is off by less than 2^38 units passes the ingress check and puts every
heartbeat of that link far ahead.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Seen with the old rule
   * - ``far_heartbeat`` (merge unit test)
     - Link 1's time runs 3 x 2^30 units ahead of local time (epoch word within the ingress check). It
       sends one heartbeat. Link 0 sends singles at local time.
     - Link 1's leaf offers its bound clamped to W_seen + 2^31 - 1 units. W follows link 0, whose singles
       are released in order and none is late.
     - The 37-bit compare wraps and ranks the heartbeat bound below link 0's next single. The root raises W
       by about 3 x 2^30 units, and link 0's later singles are all counted late.

Rule change. Every bound a leaf offers is clamped: heartbeat, silent and idle bounds as well as the bound
for a waiting single.

A late single and a clamped bound leave the compare window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Model case (``merge_pipe_full_ahead_limit``, clamp at the full window, as one
run reported it). Link 1 revives with a single stamped one tick behind its contract. Its leaf judges it
against W_seen 0, so it enters the node as a single although the root has already published (1, link 0).
After two sorter stall cycles W_seen is (1, link 0), and link 0's leaf offers its bound clamped to W_seen +
``CLAMP`` - 1. The node compares (0, link 1) with that bound, a full window apart. The clamp only bounds
keys above W_seen, and a single judged against an older W_seen can lie below the newer one.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Seen with the 2^31-unit limit
   * - ``clamp_phase`` (merge unit test)
     - Link 5 sends one heartbeat 3 x 2^30 units ahead of local time. Link 4, its sibling in the tree,
       revives after silence with a single stamped one unit below the published W, then sends singles at
       local time. Link 0 sends singles at local time.
     - The first link 4 single is counted late. Every later single of links 0 and 4 is released in order.
       No node compares keys 2^31 units or more apart.
     - The single becomes a late token at its leaf, keyed at W_seen - 1, exactly 2^31 units below link 5's
       clamped bound. Node 17 ranks the bound first, the token blocks link 4's queue, and none of link 4's
       next 20 singles is released.

Rule change. The leaves hold back a single and clamp every bound at half the window (``AHEAD_LIMIT`` =
``CLAMP`` / 2, which is 2^30 units at full scale), so the other half is left for items judged against an
older W_seen. Every passing pipeline configuration runs with it, and the RTL and the merge unit test
follow it.

Release and hold bounds
~~~~~~~~~~~~~~~~~~~~~~~

``merge_pipe_release_tight`` and ``merge_pipe_hold_tight`` are not faults. They show that the release
bound of 6 and the hold bound of 7 are exact for this pipeline. The merge testbench should measure, for
every single, the ready cycles from the cycle it is due (as defined above) to its acceptance by the
sorter, and fail above the bound that the specification states for the build under test.
