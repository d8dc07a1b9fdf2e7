Design review record
====================

The plan was reviewed twice before the RTL was written, by reviewers who had only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show. Each row gives the
failing case, its severity, the fix that went into the design, and the test or run that covers it. Test
names are those of ``dv/tests.txt`` (``make test``), unit testbenches and ``make formal`` or ``make model``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Every link silent: each leaf offered an unbounded bound, W ran away, empty frames closed without end
       and revived singles were all late. Stop had no final watermark.
     - serious
     - A silent leaf offers local time minus ``LATENESS``. At a stop every leaf offers the stop time plus the
       close delay once its FIFO is empty.
     - ``silent_midframe``, ``merge`` unit test, ``make model`` (watermark model)
   * - 2
     - Start an hour after the time base was set: epochs cleared to zero put singles in the past, and W
       started at zero crawled 2^31 units per round trip.
     - serious
     - Time is extended to the value nearest local time until a link's first epoch word. W starts at
       ``FRAME_START``, and a start with ``FRAME_START`` behind local time is refused.
     - ``far_start``, ``time_wrap``
   * - 3
     - A late event for frame k during its close was counted after bank k was read, so it landed two frames
       later or vanished.
     - serious
     - Two-step close: the close marker marks k closed (later events count as ``range``), and the bank is
       flushed and read only after the marker has left the last stage and every event pipeline has drained.
     - ``silent_midframe``, ``stress_all_16ns``
   * - 4
     - Frame settings armed mid-frame were used for the frame already running, and a truncated frame was
       corrected with its programmed length.
     - serious
     - Frame length, ``T_REF`` and R are bound to each frame in its descriptor when its boundary is computed.
       A truncated frame's descriptor carries its actual end.
     - ``apply_frame``, ``decay_frames``, ``decay`` unit test
   * - 5
     - Ring full was judged against the write pointer, so records buffered or in flight could overwrite unread
       slots.
     - serious
     - An allocation pointer that advances on acceptance decides full. The write pointer follows responses.
     - ``dma`` unit test (ring nearly full with bursts outstanding), ``dma_ring_full``
   * - 6
     - A ring shrunk mid-run let bursts run past the ring end.
     - serious
     - Ring base and size are writable only while acquisition is stopped and the DMA is idle.
     - ``regs``, ``ctrl`` unit test
   * - 7
     - An error response on one burst with another outstanding exposed bad slots or lost records uncounted.
     - serious
     - The DMA stops, holds the write pointer at the failed burst, counts every later record as lost and
       interrupts until cleared.
     - ``dma`` unit test, ``dma_error``
   * - 8
     - The root checked lateness against the last released single, so a revived link's single slipped in
       behind the published W.
     - serious
     - The root compares every single's full key with the W it has already published.
     - ``merge`` unit test (revival racing W), ``make formal`` (merge order), ``make model`` (pipeline model)
   * - 9
     - W bypassed the root and qualification registers, so windows closed before their members arrived.
     - serious
     - W travels in the stream with the singles, through the same registers and stalls.
     - ``sorter`` unit test assertion, ``poisson_basic_*``
   * - 10
     - The prompt window did not slide and only openers were delayed.
     - serious
     - Every qualified single opens its own prompt window and enters the delay line.
     - ``chain_*``, ``triple_*``, ``window_edge``, ``sorter`` unit test
   * - 11
     - x1 needs 49 bits of ticks, more than a 40-bit operand covers.
     - serious
     - The serial operand takes as many words as it needs, and R has a 32-bit mantissa with a shift.
     - ``decay`` unit test
   * - 12
     - Frame statistics received more updates per cycle than one read-modify-write could take.
     - serious
     - Narrow accumulators per module and kind, swept into the RAM.
     - ``throughput_ref_*``
   * - 13
     - The window join fed a 56-bit opener time back every cycle.
     - serious
     - Gaps are computed feed-forward and each entry keeps a narrow saturating age.
     - ``sorter`` unit test, ``make synth``
   * - 14
     - Lane sweeps and stream updates shared one RAM port, so lane accumulators wrapped during a long drain.
     - serious
     - Separate lane-fed and stream-fed counter RAMs.
     - ``overflow``
   * - 15
     - Under ``all`` the outcomes waited on pair-by-pair checks and missed the latency bound.
     - serious
     - Outcomes come from per-entry flags set in parallel. Records are queued apart and never stall the sorter.
     - ``throughput_ref_all`` (latency)
   * - C
     - Under ``all`` at 4 ns and 16 ns with every pair accepted, records exceed one beat per cycle.
     - conflict
     - The no-loss target is measured on the reference scan. On the stress scan records beyond the bus are
       dropped and counted.
     - ``stress_all_4ns``, ``stress_all_16ns``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A link whose every word is rejected (a corrupted epoch after a wrap) kept restarting its silence
       timer, so it never went silent and held W for every link.
     - serious
     - Only words accepted in time order restart the silence timer or revive a link.
     - ``bad_epoch_link``, ``make model`` (watermark model)
   * - S2
     - A start with ``FRAME_START`` more than 37 ms ahead left leaf bounds 2^32 units behind W, which broke the
       37-bit key order.
     - serious
     - A leaf raises any bound below the W it last saw to that W, and late tokens carry that W as key.
     - ``far_start``, ``merge`` unit test
   * - S3
     - A full delayed window had no rule, and a stall for it would deadlock because W travels with the stream.
     - serious
     - A single due to open a delayed window at a full buffer is skipped and counted, and the stream never
       waits.
     - ``sorter`` unit test (delayed window burst)
   * - S4
     - Frame settings armed for the next frame after its descriptor was built took effect a frame late.
     - serious
     - An arm with ``APPLY_TIME`` at or before B(k+1) rebinds frame k+1 while the merge holds its release at
       B(k+1).
     - ``apply_frame_next``
   * - S5
     - The policy and table used near ``APPLY_TIME`` depended on when heartbeats moved W.
     - serious
     - The root publishes W = ``APPLY_TIME`` before the apply marker. A window keeps the policy in force
       when it opened, and a pair is checked against the table in force when it is formed, both by
       timestamp, so heartbeat timing cannot change the result.
     - ``apply_policy``, ``merge`` unit test

Review of the record queue, lagging links and stop
--------------------------------------------------

The all-pairs record queue, lagging links, the stop drain, busy ticks to the cycle and the rule for words
offered while TREADY is low were reviewed in the same way once written, by a reviewer who had only the
requirements, the plan and the changed specification.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A link that sends only epoch words after the start kept restarting its silence timer and never
       lagged, because it had no bound, so W stayed at ``FRAME_START`` and no frame closed.
     - serious
     - An accepted epoch word restarts the silence timer, and revives the link, only once the link has a
       bound.
     - ``ingress`` unit test (epoch words only), ``epoch_only_link``
   * - R2
     - A single or heartbeat taken in the last cycles before the stop and stamped past the next boundary
       was filed against the view before the cut, in a bank that is never written.
     - serious
     - The accountant works out the bank of the stop time once, and every ingress files a word at or after
       the stop time as ``range`` in that bank from two cycles after the stop. A drop or dead ticks filed
       earlier in the frame after the frame of local time are tallied per link and filed again in the
       last frame when the stop leaves that frame unwritten.
     - ``ingress`` unit test (stop cut, refile at stop, refile cleared), ``stop_edge_words``,
       ``stop_far_words``
   * - R3
     - A word held across a stop and a time reload is taken first in the next run, extended far ahead of
       local time, and becomes the link's order reference, so the link's singles are ``order`` for
       seconds.
     - serious
     - A single or heartbeat 2^31 units or more ahead of local time is an order error. It never becomes
       the order reference, and a single counts ``order`` in the frame of local time.
     - ``ingress`` unit test (far ahead after reload), ``stop_far_words``
   * - R4
     - Under ``all`` with the reset acceptance table (every pair accepted) at the reference load, clusters
       of singles fill the 26-pair arrival share of the record queue, so some arrivals lose their records.
     - serious
     - A closing window entry whose single still has pairs in the queue moves that single to a partner
       store, so a queued pair no longer keeps its window entry. The queue has 64 entries and an arrival
       limit of 58 pairs.
     - ``throughput_ref_all_table``, the within and over rate cases of the ``sorter`` unit test,
       ``dense_partners_below``, ``stress_all_*``
   * - R5
     - With the reset values of ``LATENESS`` and ``SILENT_TIMEOUT`` a lagging link freezes W long enough for
       healthy links at 8 Mcps to overflow.
     - minor
     - The FIFO budget is stated in the specification with a worked example. ``SILENT_TIMEOUT`` resets to
       256, which meets it with ``LATENESS`` at 1024.
     - ``ctrl`` unit test, ``ctrl_header``, ``regs``
   * - R6
     - A stop before ``FRAME_START`` or exactly on a boundary had no stated last frame.
     - minor
     - The specification states the last frame of both cases as the design builds it.
     - none (text only)
   * - R7
     - The specification counted a close record toward the queue level when the close was issued, and the
       design counts it when the record enters, after arrivals of the same cycles were admitted.
     - minor
     - The specification states the design's rule. A close record counts from the cycle it enters, ahead
       of an arrival entering in the same cycle.
     - none (text only)
   * - R8
     - Pipeline model: a leaf clamped a far bound to W_seen + 2^31 - 1 units, while a late token or a
       single judged against an older W_seen could lie 2^31 units or more below it. The node next to the
       far link ranked the clamped bound first, the token stayed at the head of its link's path while the
       far link stayed ahead, and that link's later singles were counted late.
     - serious
     - Leaves hold back singles and clamp bounds at W_seen + 2^30 - 1 units (``AHEAD_LIMIT``), which
       leaves the other half of the key window for items judged against an older W_seen.
     - ``merge`` unit test (late token next to a clamped link)
   * - M1
     - Watermark model: a link whose words arrive in order but older than local time minus ``LATENESS``
       kept its silence timer running and held W for every link.
     - serious
     - Lagging links, which are treated as silent for W after ``SILENT_TIMEOUT``.
     - ``lagging_link``, ``merge`` unit test, ``make model``

Findings of the directed scenarios and the random sweep
-------------------------------------------------------

New top-level scenarios written from the specification alone, and a sweep of the random scenarios over new
seeds and settings (see the verification document), found V1 to V6. V7 came from reading the held drop
logic against the specification, V8 from the DMA burst checks, and V9 from the random sweep of the large
build. V10 to V14 came from cases worked against the specification, and V15 from a seed sweep of
``reset_one_cycle``. Each failing case is kept as a test.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A drop filed before the stop in the last frame and stamped at or after the stop time kept its own
       outcome, where the stop rule asks for ``range``.
     - serious
     - Each link holds up to 4 drops stamped ahead of local time until local time passes them, and a stop
       files the held ones against the stop time. A drop that finds the store full is filed at once
       (known issue).
     - ``stop_ahead_drops``, ``ingress`` unit test (held drops before and after the stop, full store)
   * - V2
     - A single arriving at a full prompt buffer got ``window_full`` although the oldest windows in it
       ended before its time.
     - serious
     - A single arriving at a full buffer first makes the windows that end before its time due and waits
       one cycle for them.
     - ``window_full_burst``, ``sorter`` unit test (prompt edge)
   * - V3
     - A single carrying a long W step, as the last one before a stop can, pulled many delay line entries
       into the delayed buffer at once, and five singles got ``delay_skip`` with the buffer nearly empty.
     - serious
     - Each delayed window coming in first makes the open ones that end before its start due, and a move
       into a full buffer waits one cycle.
     - ``stop_delay_skip``, ``delay_burst``, ``sorter`` unit test (far single)
   * - V4
     - Delayed windows that fall due within one W step are judged by W rather than by their times, so
       ``delay_skip`` can depend on how W advances.
     - minor
     - Each delayed entry keeps a flag that it is still open, cleared by a registered compare of its end
       with the start of the next delayed window, or once it is due and the window stage finishes an
       item, but not by its close. A move looks at the flag of the oldest entry, which it would take,
       and when in doubt waits one cycle for the compares against its own start.
     - ``window_full_edge``, ``window_full_small``, ``dense_partners_above``, ``sorter`` unit test
       (delayed step, delayed quiet)
   * - V5
     - The models had to assume that a single waiting too far ahead at a stop lies after the stop time,
       and that a lagging leaf may offer its silent bound while its FIFO still holds words.
     - minor
     - Both rules are in the specification. The first is asserted in the merge
       (``a_far_single_after_stop``), the second loses or reorders no single.
     - ``stop_far_single``, ``merge`` unit test (lagging near)
   * - V6
     - The conservation simulation failed at seed 196 because its check held a frame k+1 single, whose
       prompt window was open across the close point, to the frame k close marker. The sorter was right.
     - minor
     - The simulation check holds only the closing bank's singles to the marker, as the proof does.
     - ``formal_sim_seed196``, the straddle run of the conservation simulation
   * - V7
     - A held drop left only in a cycle in which its link passed no single or heartbeat into its order
       check, so a link that took a word in every cycle delayed it without bound, and it then counted
       ``range`` in the nearest open frame.
     - serious
     - A due drop that meets a single or heartbeat four cycles in a row holds TREADY low for one cycle,
       so it is counted within 36 cycles of local time reaching its stamp (``a_held_drop_leaves``).
     - ``ingress`` unit test (busy link), ``busy_held_drops``
   * - V8
     - After a backlog, the part burst left behind the last full burst was timed from that burst instead
       of from its oldest record, so it went out up to ``FLUSH_TIMEOUT`` cycles after the bus was free
       (in ``dma_flush_backlog`` at cycle 6,734 instead of 6,607).
     - serious
     - Every buffered record carries a 16-bit arrival stamp, and the flush timer loads the stamp of the
       first record behind the next full burst in the cycle after a grant (``a_flush_wait_bounded``,
       ``a_part_burst_not_early``). A wait of 2^16 cycles or more wraps (known issue).
     - ``dma_flush_backlog``, ``stress_all_4ns``, ``dma`` unit test (backlog)
   * - V9
     - At the rated 256 Mcps with every single qualified and every pair accepted, a burst on one link met
       a sorter backlog of about 2,000 cycles, its FIFO was full for 87 cycles, and one single was lost
       as ``overflow``.
     - serious
     - Delayed windows due for the next item move in ahead of it, up to two per cycle, and the sorter
       takes about 0.97 items per cycle with every item a qualified single. The sorter now refuses the
       merge in 3,716 cycles of the run and no single is lost.
     - ``stress_all_4ns_seed3``, ``sorter`` unit test (throughput)
   * - V10
     - Every link stamps its words ahead of local time, so W passes a stop time that is not yet known.
       Singles after the stop time kept their own outcome, and a frame closed at full length while local
       time was still inside it, so a stop there made an empty frame the last one.
     - serious
     - The merge root never moves W to local time minus 6 ticks or beyond until the last frame is set.
       The stop reaches the root's decisions 7 cycles after the stop cycle.
     - ``stop_ahead_watermark``, ``stop_ahead_frame0``, ``merge`` unit test (hold phase, W behind local
       time in every cycle)
   * - V11
     - An arm accepted against a registered copy of W three cycles old, while the root held W at
       ``APPLY_TIME`` only from two cycles later. Singles released in between passed ``APPLY_TIME`` under
       the old set although the arm was answered OKAY.
     - serious
     - The root decides the arm against the W it publishes, with W stopped while it decides, and the
       register file answers the write from that decision, 5 cycles later than other writes.
     - ``apply_near_watermark``, ``merge`` unit test (arms near W, far arms), ``ctrl`` unit test
   * - V12
     - After an apply that shortens ``WINDOW``, ended windows still held their entries behind an older open
       window, so a single got ``window_full`` or ``delay_skip`` with free room by the specification.
     - serious
     - Windows close as soon as W passes them and free their entry. Outcomes wait in an outcome store of
       twice ``WINDOW_DEPTH`` places in arrival order. The delayed buffer takes any entry that has closed
       and no longer counts as open.
     - ``apply_window_shrink``, ``apply_window_shrink_delayed``, ``window_full_store``, ``sorter`` unit test
       (shorter window, outcome store, store edge)
   * - V13
     - A reset held low for one cycle: assertions that look back across the reset edge compared cleared
       values with values from before it, and ``a_stop_time_held`` stopped the simulation.
     - minor
     - Every concurrent assertion that looks back one cycle across a reset has ``$past(i_rst_n)`` in its
       antecedent.
     - ``reset_one_cycle``
   * - V14
     - Dead ticks and drops of the first cycles of a run were filed against the view left by reset or by
       the previous run, before the first view of the run was published, and counted in no frame.
     - serious
     - The sequencer publishes frames 0 to 2 of the first view in the cycle after the start, with B(1) and
       B(2) added beside the serial bind.
     - ``start_first_words``, ``ingress`` unit test (start view)
   * - V15
     - A silent link took a single in the last three cycles before the stop cycle. Its leaf saw the link
       silent and stopping and ended its stream before the word reached the FIFO, so the single was
       counted nowhere.
     - serious
     - A stopped ingress stays out of silence while any word is in its pipeline, FIFO or output queue.
     - ``stop_last_singles``, ``reset_one_cycle_seed29``

Review of the watermark hold, the arm at the root, the first view and the open-window buffers
------------------------------------------------------------------------------------------------

These four changes were reviewed by a reviewer who had only the requirements and the changed documents.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Closes issued lowest entry first. In a backlog in which every arrival makes one window due, the
       oldest due window can wait behind newer ones for as long as the backlog lasts, its outcome holds up
       the outcome store, and the store fills with one ``WINDOW``.
     - serious
     - The windows of the four oldest undecided singles close first, then the lowest entry. In the
       design the full store held arrivals back (stall ticks) rather than giving ``window_full``.
     - ``sorter`` unit test (due backlog, Poisson backlog, store never full without a decrease),
       ``window_full_backlog``
   * - H2
     - A single arriving just after a long window ends finds the store still full for the cycles of the
       close pipeline and gets ``window_full`` although no window is open.
     - serious
     - None needed in the design: the arrival waits while a close is pending, 5 cycles in this case. The
       specification now states that hold.
     - ``sorter`` unit test (store edge, outcome store)
   * - H3
     - The delayed move rule gave no outcome when one entry has closed but still counts as open and another
       has ended with its close in the pipeline.
     - minor
     - The design waits for the close. The architecture states the rule as built.
     - ``sorter`` unit test (hazard: move behind a closed open entry)
   * - H4
     - Links that stamp ahead of local time keep their words longer behind the hold, which the FIFO budget
       did not count. With a 500-tick lead and another link holding W a link overflows in about one case
       in 40.
     - serious
     - The FIFO budget adds the lead plus 7 cycles, with worked figures. The design is unchanged.
     - none (text only, known issue)
   * - H5
     - A start with ``FRAME_START`` far ahead of local time puts W above the hold point. Items keyed at or
       below W had no stated rule.
     - minor
     - Items at or below W never wait for the hold. Only the moves of W wait while the hold point is below
       W.
     - ``far_start``, ``merge`` unit test (start 50 ms ahead)
   * - H6
     - An ``APPLY_TIME`` far ahead of W compared on 37-bit keys would read as below every head and stop W.
     - minor
     - ``APPLY_TIME`` and the frame boundaries are compared on 56 bits. The architecture says so.
     - ``merge`` unit test (far arms)
   * - H7
     - The release bound cited a cycle count the architecture did not give, and the hold and the arm
       freeze were not in the budget.
     - minor
     - The Budgets section gives the release counts, the hold and the 3-cycle freeze per arm.
     - none (text only)
   * - H8
     - A reset during the 5-cycle wait of an ``ARM`` write left its response and the arm unstated.
     - minor
     - The specification states that a reset drops the arm and its response.
     - none (text only)
   * - H9
     - With no link enabled at the start TREADY never rises, and the text opened frames 0 and 1 only on a
       TREADY rise, against the busy tick rules.
     - minor
     - Frames 0 and 1 open in the cycle after the start takes effect, as the design does.
     - none (text only)
