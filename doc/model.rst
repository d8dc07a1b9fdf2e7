Murphi models of the merge
==========================

The watermark merge is the one place where the block's correctness rests on a protocol rather than on a
datapath, so we checked it with two small Murphi models before its RTL was written. The first model
follows the watermark protocol one message at a time: link words, silence and revival, leaf offers, the
root and W travelling back to the leaves. The second follows the leaf, node and root pipeline cycle by
cycle, because that pipeline reads W at the leaves and writes it at the root a few cycles later. Both run
under rumur at the smallest size where two links can collide, with times scaled down to a few ticks.

The models found three rules that needed to change. Both models carry the changed rules, and
``model/run.sh`` still reproduces each counterexample by switching its change off.

Running the models
------------------

``make model`` runs ``model/run.sh``. It needs the Debian package ``rumur``. The script generates each
configuration into ``build/model``, compiles the verifier with ``cc -O2 -mcx16``, runs it for at most five
minutes and prints one line per configuration and a final ``N passed, N failed``. A configuration either
has to finish with no error, or has to fail with the named property after the change shown. A run
that does not finish, or that fails any other way, is a failure. The whole script takes about seven minutes
on an 8-core machine.

.. list-table:: Configurations and results
   :header-rows: 1

   * - Configuration
     - Change
     - Expected result
     - States
   * - ``watermark``
     - none
     - no error
     - 1,325,359
   * - ``watermark_lagging_link``
     - ``LAGGING_BOUND`` false
     - watermark held back past the silence timeout
     - stops at the error
   * - ``watermark_stop_bound``
     - ``STOP_DRAIN`` false, ``TIME_LAST`` 2
     - merge drains after stop (liveness)
     - stops at the error
   * - ``watermark_late_silent_bound``
     - ``SILENT_SHIFT`` 1
     - single from a link within its contract was not released
     - stops at the error
   * - ``merge_pipe_d2``
     - D = 2
     - no error
     - 10,279,036
   * - ``merge_pipe_d3``
     - D = 3
     - no error
     - 12,757,621
   * - ``merge_pipe_unclamped_bounds``
     - ``CLAMP_BOUNDS`` false
     - node compares keys a half window or more apart
     - stops at the error
   * - ``merge_pipe_release_tight``
     - ``RELEASE_BOUND`` 5
     - single not released within the bound
     - stops at the error
   * - ``merge_pipe_late_silent_bound``
     - ``SILENT_SHIFT`` 1
     - single from a link within its contract was late
     - stops at the error

Each passing run takes under three minutes, and each failing one stops within half a minute.
The ``SILENT_SHIFT`` runs move the silent bound one tick later than the rule allows. They show that both
models reach the revival boundary, where a revived word is exactly ``LATENESS`` behind local time.

Scaling
-------

One model time unit stands for one tick, and keys are (time, link) packed as time x 2 + link, so equal
times order by link as in the RTL. ``CLAMP`` stands for the 2^31-unit window of the 37-bit tree keys. A
single ``CLAMP`` or more ahead of the W its leaf saw waits there, and the leaf offers the clamped bound
(W_seen time + ``CLAMP`` - 1, highest link). Neither model wraps time, so every run is bounded instead.

Watermark protocol model
------------------------

``model/cbd_watermark.m`` has two links. Link 0 keeps the link contract and sends one single and one
heartbeat. Link 1 may break it and sends two singles and one heartbeat at any time from 0 up to local time
plus ``LEAD``, in any order, so it produces order errors, words older than local time - ``LATENESS`` and
words that revive it after silence. Local time runs from 0 to 5 ticks, with ``LATENESS`` 1, ``LEAD`` 1,
``SILENT_TIMEOUT`` 1 and ``CLAMP`` 2.

Each link has an ingress (order check, silence timer, lag timer, FIFO) and a leaf. The leaf takes the FIFO
head and turns a single into an item or a late token, keeps a single that is too far ahead, and otherwise
shows the root a fresh bound. At a stop, once the leaf has seen the current W, a single that is too far
ahead is counted at once instead of waiting. In the RTL such a single always lies after the stop time,
because W trails local time by at most about ``LATENESS`` + ``SILENT_TIMEOUT``, far less than 2^31 units.
``CLAMP`` is too small in the model for that to hold, so the model counts it only when it is at or after
the stop time and otherwise lets it wait. The root takes the smallest offer once every leaf has one, as the tree would. A leaf's
view of W lags the root's by any amount, so every delay D is covered. The silence timer may expire at any
time from one tick after the link's last word up to ``SILENT_TIMEOUT``, and never while the FIFO holds a
word. The lag timer counts the ticks in which the link's latest accepted time is earlier than local time -
``LATENESS``, and the link may start lagging at any count from one up to ``SILENT_TIMEOUT``. A lagging leaf
offers the silent bound, and only a word no earlier than local time - ``LATENESS`` ends lagging.

Time is coarse. A new word, a silence or a stop only happens when the merge has done all it can, and local
time only moves once, in addition, every leaf has seen the current W. A tick therefore stands for a stretch
of time that is long against the pipeline, and races inside the pipeline are left to the second model.

The model checks the following:

* A released single is never below an earlier one, and W never goes back (the root checks both).
* Every single is released, counted (``order`` or ``late``) or still in flight, and none is released or
  counted twice.
* A single from a link that has kept the contract so far is released, never counted ``order`` or ``late``.
* A leaf never sees a W the root has not published. While running, W stays at or below (local time +
  ``LEAD``, highest link), which holds as long as one link keeps the contract.
* Whenever local time moves, W is at least (local time - ``LATENESS`` - ``SILENT_TIMEOUT``, link 0). This
  is the property that a link whose words are rejected or fall behind cannot hold W for the others.
* After a stop the merge can always drain, which rumur checks as a liveness property, and no state is
  stuck.

It leaves out outcome counters (a single only records that it has an outcome), FIFO overflow (the FIFO holds
every word a link can send), holding registers, epoch and malformed words, frames and markers, the tree
shape and its skid buffers, link disable and a change of ``LATENESS`` while running. A faulty link never
leads local time by more than ``LEAD``. Three links ran past five minutes even with fewer words and a
shorter run, so the model stays at two.

Merge pipeline model
--------------------

``model/cbd_merge_pipe.m`` has two leaves, one node and the root, and one rule step is one clock cycle.
Both links keep the contract. Link 0 sends two singles and a heartbeat, link 1 one single and a heartbeat,
each word stamped between local time - ``LATENESS`` and local time. The run lasts 8 cycles of traffic and
then stops and drains. ``LATENESS`` is 1, ``LEAD`` 0, ``SILENT_TIMEOUT`` 2 cycles and ``CLAMP`` 4.

.. list-table:: Pipeline stages in the model
   :header-rows: 1

   * - Stage
     - Behaviour
   * - Ingress
     - A word is written to a 2-entry FIFO and can be read in the next cycle. The word clears the silent
       flag and restarts the timer in the cycle it arrives.
   * - Leaf
     - Computes its offer from the FIFO head, W_seen, the silent flag and local time, and pushes it into the
       node's skid buffer every cycle the buffer has room.
   * - Skid buffer
     - Two entries per node input. It accepts a push when it held fewer than two entries at the start of
       the cycle.
   * - Node
     - Forwards the smaller head into its output register once both inputs have a head and the register
       is free.
   * - Root
     - Takes the node register when its own output register is free or being emptied. A bound that raises
       W makes a beat carrying only W. A single leaves with the W published with it.
   * - W feedback
     - W_seen is the published W of D cycles ago, through D registers.
   * - Sorter
     - Accepts the root's output register when ready. Ready may be low in up to two cycles of a run.

On top of the protocol properties that apply here (order, nothing lost or duplicated, no single from a
healthy link late at the leaf or at the root) the pipeline model checks the following:

* The sorter never receives a single below a W it has already received, and W at the sorter never goes
  back.
* The node never compares two keys ``CLAMP`` or more apart, since the 37-bit modular compare is only
  exact inside that window.
* Release bound. A single is due once it has left its leaf and the other leaf offers a key above it. From
  then on it reaches the sorter within 6 cycles in which the sorter is ready. With the bound set to 5 the
  model finds a case, so 6 is exact for one node.
* After the stop the merge drains within 18 ready cycles. This is a progress check only, because the
  number depends on the scaled ``CLAMP``.

The worst case the model found has three entries ahead of the single in the two skid buffers. Those go
first, one per cycle, and the single then needs one cycle into the node register, one into the root output
register and one for the sorter to take it. The bound is the same for D = 2 and D = 3, because W only
decides when a single becomes due and not how fast it moves afterwards. A deeper tree adds stages and skid
buffers, so the formal proof at four links states its own number.

The model leaves out late singles and order errors (model one covers them), heartbeats or singles ahead of
local time, more than two stall cycles per run, FIFO RAM read latency beyond one cycle, a multi-cycle leaf
pipeline, frames, markers and apply, and time wrap.

Decisions the models make
-------------------------

The specification left these points open. The models take them as follows, and the RTL should match.

* On equal keys a node and the root take a single or late token before a bound, then the lower link. The
  other order also passes model one, so it is a choice, not a requirement.
* A bound carries the key (time, own link). The clamped bound for a waiting single is (W_seen time +
  2^31 - 1 units, highest link), and a late token carries W_seen as its key.
* A heartbeat leaves the FIFO when the leaf offers it. Afterwards an idle, non-silent leaf offers the
  larger of (the link's latest accepted time, own link) and W_seen.
* A forwarded bound is consumed, and stale bounds in a skid buffer are forwarded in turn, not overwritten.
* The root takes nothing from the tree while its output register holds a beat the sorter has not taken.
  This is what keeps W behind the singles it covers, because W cannot move while a single waits.
* The silent flag is cleared in the cycle a word is accepted. The leaf must never offer the silent bound in
  a cycle after a word was accepted, even if that word has not yet reached the FIFO read port, or the bound
  can overtake the word.
* A late token never raises W. The root checks that its key is not above the published W.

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
``SILENT_TIMEOUT`` is lagging, and its leaf offers the silent bound as if the link were silent. Only a word
no earlier than local time - ``LATENESS`` ends lagging. Every accepted word still restarts the silence
timer, and the link's singles are released or counted late as usual. The interface specification gives the
exact rule.

A stop bound strands singles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Model case (``watermark_stop_bound``, as one run reported it). At local time 2, link 1 has a single at time
3 in its FIFO (it leads local time by one tick) and the acquisition stops. Leaf 0 offers the stop bound (2,
link 0) every cycle, the root takes it every time, and the single never leaves. The same happens to a single
exactly at the stop bound from a link with a higher index. Adding the close delay to the stop bound, as the
architecture does, only narrows the case to singles that lead local time by more than the close delay.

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

Rule change. At a stop, each leaf offers end of stream once its FIFO and holding registers are empty. A
node orders end of stream after every key. When every input has ended, the root raises W to the stop bound
and the merge is empty. Once the last frame is set, a single that is too far ahead is counted at once, and
the root counts a single past the close point of the last frame without releasing it. Singles at or after
the stop time are counted ``range`` in the last frame.

Unclamped bounds leave the compare window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Model case (``merge_pipe_unclamped_bounds``, as one run reported it). After a sorter stall, W_seen is still
0 when link 1 goes silent at local time 6. Its silent bound (5, link 1) reaches the node against link 0's
bound (1, link 0), four time units apart, which is a full window at this scale. Only singles were clamped,
so nothing stopped a bound from leaving the window. At full scale the plain trigger is a heartbeat, since an
epoch that is off by less than 2^38 units passes the ingress check and puts every heartbeat of that link far
ahead.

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

Rule change. Every bound a leaf offers is clamped to W_seen + 2^31 - 1 units: heartbeat, silent and idle
bounds as well as the bound for a waiting single.

Release bound
~~~~~~~~~~~~~

``merge_pipe_release_tight`` is not a fault. It shows the release bound of 6 is exact for one node. The
merge testbench should measure, for every single, the ready cycles from the cycle it is due (as defined
above) to its acceptance by the sorter, and fail above the bound that the specification states for the
build under test.
