Synthesis and timing
====================

We synthesize the block with the stock OpenROAD flow scripts on ASAP7 and time the netlist at the
slow corner before placement. Both builds go through whole, with their unit tops kept apart as
described below. The large build comes to about 1.24 million cells and the small one to about half a
million. Every unit is also synthesized alone with the large build's parameters. Every run uses
the same config (``syn/config.mk``) and constraints (``syn/constraint.sdc``). The same config drives
the layouts of ``make pnr`` and the netlist of the small build is simulated by ``make gate``, both
described further down.

A run has two steps. The flow's ``synth`` target runs Yosys with the slang front end and maps the
netlist onto the slow-corner cells. ``syn/synth_timing.tcl`` then loads the netlist into OpenROAD
with the SDC and reports setup timing at the slow corner. The clock is ideal and there is no wire
delay yet, so layout will lose part of this slack to wires and clock skew.

Running it
----------

``make synth`` needs ``FLOW_HOME`` pointing at the flow scripts. It starts the runs of
``SYNTH_RUNS`` (each ``name:top:build``), ``SYNTH_JOBS`` at a time, and prints one line per run.
``SYNTH_MEMORY_GB`` caps the virtual memory of every process of a run, so a run that outgrows the
machine stops on its own instead of starving the others.

.. code-block:: sh

   make synth                                   # every run, four at a time
   make synth SYNTH_JOBS=6
   make synth SYNTH_RUNS=sorter:cbd_sorter:large
   make synth SYNTH_RUNS=top_large:cbd_top:large SYNTH_JOBS=1 SYNTH_MEMORY_GB=14

The last line is the whole large build, which we start alone and in the background. Run times and
memory of both builds are given under Results.

Each run starts from an empty folder ``build/synth/<name>/``. Its reports are in
``reports/asap7/<name>/base/`` below that folder.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Report
     - Contents
   * - ``synth_stat.txt``
     - Yosys cell count and area by cell type
   * - ``synth_check_setup.rpt``
     - Unclocked inputs, unconstrained endpoints and loops (empty when there are none)
   * - ``synth_timing.rpt``
     - The 20 worst setup paths to distinct endpoints
   * - ``synth_timing_reg2reg.rpt``
     - The same, for paths from a register or macro to a register or macro
   * - ``synth_summary.txt``
     - Cells, macros, area, worst slack overall and between registers, worst path

``make synth`` exits non-zero when a run fails, a report is missing, the constraint check finds
anything, or a run has negative setup slack. It fails at once when ``FLOW_HOME`` is not set.

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang``, ``-noabc``
   * - ``VERILOG_DEFINES``
     - ``-D CBD_ASAP7_MACROS``, so the RAM wrappers place fakeram7 and fakeregfile macros
   * - ``VERILOG_TOP_PARAMS``
     - ``NUM_LINKS``, ``WINDOW_DEPTH``, ``DELAY_DEPTH`` of the build (a top without one ignores it)
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - Every macro shape the wrappers can pick
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``, each corner with the macro libraries added
   * - ``ABC_AREA``
     - 1
   * - ``ADDER_MAP_FILE``
     - empty
   * - ``SYNTH_KEEP_MODULES``
     - The unit tops and every link ingress, for ``cbd_top`` only
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``
     - ``2 2``, ``fake.*``
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps, and 70 ps for frame_stats and decay, for layout (see Hold after routing)
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/corner_report.tcl``, for layout

We map with the area script of abc. On frame statistics the speed script took 29 minutes of CPU
time against 6.5 for the area script, and every run meets timing with the area script.
``make synth ABC_AREA=0`` selects the speed script. The file list is ``rtl/cbd_common.f`` followed
by every other ``rtl/cbd_*.sv``, packages first.

A run of ``cbd_top`` keeps the unit tops (merge, sorter, accountant, frame statistics, decay, DMA,
control and every link ingress) as modules of their own, so abc maps one unit at a time. Flat, abc on
the large build grew past 11 GB. No logic is optimized across a kept boundary, but a unit top has
registered ports on most of its paths, so little is lost there. An earlier rule kept every module of
more than about 2000 gate equivalents, 58 of them in the small build, down to the merge nodes and the
sorter windows. It cost the small build 36% more cells (516,570 against 380,022 flat) and 325 ps on
the sorter path below, so we keep only the unit tops now.

The flow stops when an inferred memory is over 4096 bits. Arrays over that size go through the RAM
wrappers and become macros, so a run that stops there points at an array that should.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock ``core_clock``
     - 2222 ps
     - ``i_clk``
   * - Input delay, maximum and minimum
     - 667 ps, 50 ps
     - every input but ``i_clk``
   * - Output delay, maximum and minimum
     - 667 ps, -50 ps
     - every output
   * - Driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input but ``i_clk``
   * - Load
     - 4 fF
     - every output

The maximum delays leave 30% of the period to the logic outside the block on each side. The minimum
input delay stands for the clock-to-output time of the driving register, and the negative minimum
output delay for the hold time of the capturing one.

The SDC has no timing exception. Synthesis timing adds one in ``syn/synth_timing.tcl``, which
makes paths from ``i_rst_n`` false. The reset fans out to thousands of flops and is buffered only at placement,
so its timing means nothing before then. Because of this exception, an output driven straight from
``i_rst_n`` (``o_bready`` of the DMA) is unconstrained in the synthesis report. The constraint check
runs before the exception is applied.

Results
-------

Every figure below was measured by ``make synth`` at the slow corner (SS, 0.63 V, 100 C) before
placement. Slack is given overall and for paths between registers and macros only. The list
after the tables says which RTL each row was measured on.

.. list-table::
   :header-rows: 1
   :widths: 13 19 8 11 8 11 14 16

   * - Run
     - Top
     - Build
     - Cells
     - Macros
     - Area (um^2)
     - Worst slack (ps)
     - Register to register (ps)
   * - ingress
     - ``cbd_link_ingress``
     - large
     - 9,222
     - 1
     - n/a
     - 817
     - n/a
   * - merge
     - ``cbd_merge``
     - large
     - 222,208
     - 0
     - 28,689
     - 551
     - 1,171
   * - sorter
     - ``cbd_sorter``
     - large
     - 232,778
     - 2
     - 31,285
     - 414
     - 414
   * - acct
     - ``cbd_acct``
     - large
     - 145,762
     - 28
     - 21,874
     - 961
     - 1,401
   * - frame_stats
     - ``cbd_frame_stats``
     - large
     - 200,015
     - 8
     - 21,916
     - 126
     - 1,026
   * - decay
     - ``cbd_decay``
     - large
     - 20,104
     - 0
     - 1,978
     - 1,065
     - 1,424
   * - dma
     - ``cbd_dma``
     - large
     - 33,917
     - 2
     - 5,295
     - 866
     - 1,415
   * - ctrl
     - ``cbd_ctrl``
     - large
     - 28,007
     - 0
     - 3,950
     - 1,087
     - 1,522
   * - top_small
     - ``cbd_top``
     - small
     - 539,930
     - 12
     - 75,216
     - 506
     - 506
   * - top_large
     - ``cbd_top``
     - large
     - 1,237,870
     - 72
     - 172,091
     - 423
     - 423

The worst paths run between these points. Flop names are given without the suffix Yosys adds.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Run
     - Worst path
     - Worst register-to-register path
   * - ingress
     - ``i_enable`` to ``o_tready``
     - ``single_held_r`` to ``u_fifo_ram.g_macro.g_tile[0].g_64x64.u_macro``
   * - merge
     - ``i_start`` to ``o_item_ready[1]``
     - ``g_node[3].u_node.g_queue[0].entry_r[222]`` to a flop of the same node
   * - sorter
     - ``w_item_r[168]`` to ``u_records.r1_clock_r[10]``
     - the same
   * - acct
     - ``i_rd_module[3]`` to ``u_counters.u_stream_bank.g_ram[0].u_ram.g_macro.read_done_r``
     - ``u_counters.stream_r[8]`` to ``u_counters.u_stream_bank.g_field[9].g_bank[1].acc_r[71]``
   * - frame_stats
     - ``i_stats[12]`` to ``u_bank.g_field[2].g_bank[1].acc_r[130]``
     - ``u_bank.g_ram[0].u_ram.g_macro.g_tile[0].g_32x46.u_macro`` to ``u_bank.s2_data_r[78]``
   * - decay
     - ``i_count_valid`` to ``u_mult.carry_r[75]``
     - ``u_mult.o_result[42]`` to ``table_index_r[8]``
   * - dma
     - ``i_flush_timeout[13]`` to ``u_lm_ring.timer_r[12]``
     - ``u_lm_ring.waiting_r[3]`` to ``u_lm_ring.issue_left_r[11]``
   * - ctrl
     - ``i_dma_idle`` to ``u_regs.o_shadow_set[174]``
     - ``u_regs.wr_offset_r[5]`` to ``u_regs.o_shadow_accept[704]``
   * - top_small
     - ``u_sorter.w_item_r[168]`` to ``u_sorter.u_records.r1_clock_r[0]``
     - the same
   * - top_large
     - ``u_sorter.w_item_r[168]`` to ``u_sorter.u_delayed.due_r[30]``
     - the same

Which RTL each row was measured on:

- top_small and top_large: the RTL with the held ingress drops and the sorter's window fixes, before
  the delayed-window flags of the sorter, the port stall for held drops and the arrival stamps of the
  DMA (see the unit runs below).
- merge, sorter and acct: the RTL with the partner store of the sorter, the shared stop bank of the
  accountant and the 2^30-unit merge limit, before the held ingress drops and the window fixes. The
  merge has gained assertions only since then.
- ingress: the same RTL, 9,222 cells and +817 ps. Its area and register figures come from an earlier
  run before the stop refile.
- frame_stats, decay, dma and ctrl: an earlier revision. Their RTL has not changed since.

The unit runs took 20 to 30 minutes each, two at a time on a machine shared with two layouts. The
small build took 57 minutes, 45 of them in Yosys, with a peak of 1.8 GB. The large build took 89
minutes, 79 of them in Yosys, with a peak of 4.3 GB.

Both builds meet timing. In the small build the worst path has +505.9 ps. It starts at the item
register of the sorter (``u_sorter.w_item_r[168]``) and ends in the clock field of the record queue
(``u_sorter.u_records.r1_clock_r[0]``) through 52 cells, and the other 19 of the 20 worst paths
start at the same flop and end in the same stage (``r1_hit_r``, ``r1_delayed_r``,
``r1_multiple_r``), within 1 ps of it. The large build has +423.4 ps, from the same flop to the
due flags of the delayed windows (``u_sorter.u_delayed.due_r[30]``) through 47 cells, and its 20
worst paths also start there and end in ``due_r`` or the first stage of the record queue, within
2 ps. The statistics path that failed an earlier small build by 8.2 ps
(through ``u_sorter.u_stats.shares_r``, with 58 kept boundaries) takes the final join alone and does
not show among the worst paths. The SDC has no exception beyond the reset one described above, and
the clock was not relaxed.

Unit runs of the changed RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress, the sorter and the dma were synthesized alone again with the large build's parameters
after these changes (``make synth SYNTH_RUNS=<unit>:<top>:large``). The last three rows are the RTL
of this revision, which neither whole build has yet:

.. list-table::
   :header-rows: 1
   :widths: 14 46 12 14 14

   * - Run
     - Change
     - Cells
     - Worst slack (ps)
     - Worst path ends at
   * - ingress
     - up to 4 drops stamped ahead of local time are held until local time passes them
     - 10,439
     - 816.8
     - ``o_tready``
   * - sorter
     - windows that end before an arriving single or delayed window are made due first
     - 237,733
     - 340.9
     - ``u_records.r1_delayed_r[37]``
   * - ingress
     - a due held drop that meets a word 4 cycles in a row closes the port for one cycle
     - 10,563
     - 773.6
     - ``o_tready`` (from ``i_run``)
   * - sorter
     - each delayed entry keeps a flag of whether it still counts as open, cleared by a registered
       compare with the start of the delay-line head
     - 243,470
     - 414.9
     - ``u_records.r1_multiple_r[11]``
   * - dma
     - every buffered record carries a 16-bit arrival stamp, and the flush timer of a part burst
       starts from its oldest record
     - 49,398
     - 847.2
     - ``u_lm_ring.timer_r`` (from ``i_flush_timeout[15]``)

The sorter's worst path still starts at ``w_item_r[168]`` and lost 74 ps to the new latch select in
front of the windows.

The units changed by the local-time hold of W, the arm decided at the merge root, the first frame view
of a run and the open-window buffers with the early delayed moves were synthesized alone once more
(``make synth SYNTH_RUNS="sorter:cbd_sorter:large merge:cbd_merge:large ctrl:cbd_ctrl:large
acct:cbd_acct:large ingress:cbd_link_ingress:large top_small:cbd_top:small top_large:cbd_top:large"``).
These rows are the current RTL:

.. list-table::
   :header-rows: 1
   :widths: 14 46 12 14 14

   * - Run
     - Change
     - Cells
     - Worst slack (ps)
     - Worst path ends at
   * - sorter
     - windows free their entry at close, outcomes wait in an outcome store in arrival order, the
       closes of the four oldest undecided singles go first, and delayed windows move in ahead of
       their item, up to two per cycle
     - 268,369
     - 364.4
     - ``u_records.r1_prompt_r[43]`` (from ``w_item_r[55]``)
   * - merge
     - W held 6 ticks behind local time, arms taken or refused at the root
     - 222,685
     - 603.2 (1,133.9 register to register)
     - ``o_item_ready[1]`` (from ``i_start``)
   * - acct
     - frames 0 to 2 of the first view added beside the serial bind
     - 145,144
     - 941.7 (1,392.9 register to register)
     - ``u_sequencer.stop_time_r[35]`` (from ``i_stop``)
   * - ctrl
     - the arm check moved to the merge root
     - 27,239
     - 1,063.2 (1,520.0 register to register)
     - ``u_regs.o_time_set[35]`` (from ``i_dma_idle``)
   * - ingress
     - a stopped link stays out of silence while a word is on its way
     - 10,757
     - 773.5
     - ``o_tready`` (from ``i_enable``)
   * - top_small
     - the small build with all of the above
     - 575,527 (12 macros, 79,823 um^2)
     - 434.7
     - ``u_sorter.u_records.r1_prompt_r[21]`` (from ``u_sorter.w_item_r[168]``)
   * - top_large
     - the large build with all of the above
     - 1,276,363 (72 macros, 177,399 um^2)
     - 345.4
     - ``u_sorter.u_records.r1_delayed_r[89]`` (from ``u_sorter.w_item_r[56]``)

The small build took 12 minutes and the large one 29, one after the other on an otherwise idle machine.
Both worst paths stay in the sorter, from its item register into the first stage of the record queue.
The unit layouts under Layout results are of this RTL.

Reading the figures
-------------------

A path from an input port carries the 667 ps input budget. Inside the top level these ports are
mostly driven by registers of the neighbouring unit, so such a path gains most of that budget back
(for example ``i_stats`` of frame statistics comes from registers in the sorter). The
register-to-register slack is the figure that layout has to keep. The fakeram and fakeregfile
libraries have one corner only, so macro timing is the same at both corners.

Paths between units are timed only in the whole builds. ``syn/unit_paths.tcl`` writes the worst
path into each unit top from the flops and macros of the other units to ``synth_unit_paths.rpt``.
It is run through the flow's ``run`` target on a finished ``make synth`` run:

.. code-block:: sh

   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/synth/top_small \
     DESIGN_NAME=cbd_top DESIGN_NICKNAME=top_small CBD_BUILD=small \
     run RUN_SCRIPT=$PWD/syn/unit_paths.tcl RUN_LOG_NAME_STEM=unit_paths

On the small build of the results above, the worst of these paths has +782.5 ps. It runs from the
statistics output of the sorter (``u_sorter.u_stats.o_stats[31]``) into the accumulator bank of
frame statistics (``u_stats.u_bank.g_field[0].g_bank[0].acc_r[77]``). The paths into every other
unit have more than +1.1 ns, and most of them start at the run and start controls of
``u_ctrl.u_modes``. The large build has not been through this script.

Layout
------

We lay out unit by unit through the whole stock flow: floorplan, placement, clock tree, global and
detailed routing, and the final report with extraction. ``cbd_top`` holds no logic of its own, only
the unit instances and their wiring, so the eight runs below lay out every gate of the block. A unit
of more than about 40,000 cells goes at the ``reduced`` size of ``syn/config.mk`` (4 links, a
4-entry window and a 16-entry delay line), because a layout of 60,000 cells on ASAP7 takes 18 GB
and merge alone has 229,000 cells at the large size. Neither whole build is laid out.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Run
     - Top
     - Build
   * - ingress
     - ``cbd_link_ingress``
     - large
   * - decay
     - ``cbd_decay``
     - large
   * - ctrl
     - ``cbd_ctrl``
     - large
   * - dma
     - ``cbd_dma``
     - large
   * - merge
     - ``cbd_merge``
     - reduced
   * - acct
     - ``cbd_acct``
     - reduced
   * - frame_stats
     - ``cbd_frame_stats``
     - reduced
   * - sorter
     - ``cbd_sorter``
     - reduced

``make pnr`` runs the list of ``PNR_RUNS`` one at a time with ``PNR_CORES`` threads (4 by default),
each from an empty folder ``build/pnr/<name>/`` with the flow's output in ``flow.log``. After each
run ``syn/check_pnr.py`` reads the reports and prints one line, and ``make pnr`` fails if any run
fails. A run fails when

- the flow exits with an error, or stops before its final report, and then the check prints the
  slack of the last stage that timed the design,
- the detailed router reports unrouted nets or any DRC violation (``5_2_route.json`` or
  ``5_route_drc.rpt``),
- ``6_corners.rpt`` is missing, holds a line the check cannot read, or lacks setup or hold slack at
  WC or BC,
- any of these slacks is negative, which the check decides from the sign of the figure, so that
  ``-0.000`` fails,
- ``core_clock`` is missing from the report, or any clock has a period over 2222 ps,
- the constraint check is missing or found an unclocked or unconstrained point.

``make pnr-check`` reads the reports of finished runs again without running the flow, and
``PNR_DIR`` points it at another folder of runs.

The flow times both corners in one analysis and its reports give only the worse of the two.
``syn/config.mk`` therefore hooks ``syn/corner_report.tcl`` onto the end of the final report. It
writes the worst setup and hold path of each corner after extraction to ``6_corners.rpt``, with the
slack to a femtosecond, then the period of every clock and the outcome of ``check_setup``, whose
findings go to ``6_check_setup.rpt``. Run alone through the flow's ``run`` target, the script loads
the final layout itself.

.. code-block:: sh

   make pnr                                      # every unit, one after the other
   make pnr PNR_RUNS=decay:cbd_decay:large
   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/pnr/decay \
     DESIGN_NAME=cbd_decay DESIGN_NICKNAME=decay CBD_BUILD=large \
     run RUN_SCRIPT=$PWD/syn/corner_report.tcl RUN_LOG_NAME_STEM=6_corners

Port clock
~~~~~~~~~~

In the block, the register that drives a unit input or captures a unit output sits on the same clock
tree as the unit itself. After CTS the unit sees its clock late by the insertion delay of its tree,
and so does its neighbour. ``syn/constraint.sdc`` therefore times the ports against a virtual clock
(``port_clock``) with a source latency of 120 ps, and gives ``core_clock`` the same ideal latency, so
that both are aligned before CTS. When the flow propagates the clocks, the ideal latency gives way to
the real tree, while the source latency of the virtual clock stays. The input and output delays keep
their separate minimum and maximum values.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Port constraint
     - Min (ps)
     - Max (ps)
   * - Latency of ``port_clock``
     - 120
     - 120
   * - Input delay
     - 50
     - 667
   * - Output delay
     - -50
     - 667

The 120 ps was taken below the BC minimum of the ingress tree after CTS (125 to 161 ps at BC, 207 to
261 ps at WC, 1,986 flops behind four buffer levels), where the tree is timed with the wire
estimate. OpenSTA takes one latency for both corners. Without the virtual clock, every input that
goes straight to a flop missed hold by the whole insertion delay and took a chain of hold buffers.

Extraction after routing puts the trees earlier than the estimate does. ``report_clock_latency`` on
the final layouts, over both corners, gives 63.6 to 137.6 ps at the flops of decay and 93.8 to 194.8
ps in frame_stats. A neighbour on the earliest branch would then launch an input up to 56 ps before
the port clock, so the input hold slack must keep that much in hand. The worst hold slack from an
input to a flop at BC is 122.0 ps in decay and 128.6 ps in frame_stats, so both do. The earliest
flops of ctrl (122.4 ps) and merge (125.4 ps) see the clock after the port clock, and the ingress
tree starts at 97.2 ps, against 93.4 ps of input-to-flop hold slack at BC. The dma, acct and sorter
layouts were not read this way.

Output hold is the weaker side. The neighbour's capturing flop is assumed at 120 ps, while in the
block it sits at about our own insertion delay, give or take the skew between the two branches. The
50 ps of the minimum output delay must then cover its hold time and that skew.

Hold after routing
~~~~~~~~~~~~~~~~~~

Hold is repaired twice, after CTS and after global routing, and both times the clock tree is timed
with the platform's wire estimate. After detailed routing the final report times it with extracted
parasitics, which put the same tree earlier at BC. A register that drives an output port then
launches earlier than repair assumed, while the port is still captured at the fixed
``port_clock``. Input paths gain slack instead, and register-to-register paths see both ends move.
On the layouts of 8873e8c, with a 20 ps margin everywhere, a frame_stats flop saw its clock at
145.8 ps after global routing and at 99.7 ps after extraction, and between these two steps the
worst output hold slack at BC fell by 57.6 ps in frame_stats and 37.5 ps in decay. Register paths
moved by less than 20 ps.

Repair therefore aims past zero by ``HOLD_SLACK_MARGIN``. It is 20 ps for most units, which also
covers the few picoseconds that detailed routing takes from the address pins of the ingress FIFO
macro. Frame_stats and decay missed hold at BC with 20 ps, on outputs driven straight from
registers, by 1.423 ps (``state_r[10]`` to ``o_frame_done``) and 0.028 ps (``u_mult.o_result[20]``
to ``o_corr[20]``), so they use 70 ps. At 8873e8c the two took 490 and 194 hold buffers after CTS,
and now take 4,824 and 1,190. WC setup fell from 57.0 to 47.082 ps in frame_stats and from 502.2 to
479.600 ps in decay.

The flow has no incremental detailed router, so hold cannot be repaired once more after routing. A
second ``detailed_route`` after a repair on the extracted layout of frame_stats started from
scratch, with about a million violations, and was stopped.

Corner libraries
~~~~~~~~~~~~~~~~

The BC corner reads the FF libraries of the standard cells and has timing arcs for every cell that
WC has. Its SIMPLE library is a newer release than the SS one and adds an unconditional arc from
each input of XOR2 and XNOR2 (``xp5``, ``x1``, ``x2``) and from each input of ``HAxp5`` to ``SN``.
OpenSTA drops those extra arcs with warning STA-1111. The conditional arcs of the same cells remain
at both corners, so these cells are still timed at BC.

The fakeram7 and fakeregfile macros have a single library, at 0.7 V and 25 C, and it is loaded at
both corners. Macro clock-to-output, setup and hold times are therefore the same at WC and BC, and
neither corner checks the macros at its own voltage and temperature. A path into or out of a macro
is timed correctly only on its standard-cell part.

Layout results
~~~~~~~~~~~~~~

The layouts below were made on commit 5bfa76b, which has the RTL, SDC and flow settings of this
revision. Each passes ``syn/check_pnr.py``: the flow ended without error, every net is routed, the
router reports no DRC violation, no setup or hold slack is negative at WC or BC, both clocks have
the 2222 ps period and the constraint check is clean. Each unit was laid out with
``make pnr PNR_RUNS=<its entry>`` at the default four threads, up to four layouts at a time, and a
layout was paused while memory ran short. Plain ``make pnr`` has not run as one command on this
revision. The detailed routing of the dma was stopped to free memory and then continued from its
global-routing database with the same settings, outside ``make pnr``, and its report was read by the
same check.

The acct and sorter were not laid out again after the last change. Detailed routing of acct was
killed for memory at 24.4 GB, 90% through its first pass with 8,481 violations, on a machine of 23.5
GiB. The sorter was stopped in detailed routing to give its memory to the other layouts, and a
second try from its global route was killed for memory beside the dma. Their rows come from
``make pnr`` on commit 8873e8c, whose RTL, SDC and settings for these two units are the ones above,
read by the earlier check. That check gave slack to 0.1 ps and had neither the clock nor the
constraint check, and it passed both.

Slack is after extraction, in ps, as ``6_corners.rpt`` gives it. Cells are standard cells without
fill, and hold buffers are those that repair inserted after CTS and after global routing.

.. list-table::
   :header-rows: 1
   :widths: 11 9 9 7 10 9 9 9 9 9 11 9

   * - Run
     - Build
     - Cells
     - Macros
     - Area (um^2)
     - Utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Hold buffers
     - Peak memory (GB)
   * - ingress
     - large
     - 12,299
     - 1
     - 1,883
     - 43%
     - 713.904
     - 47.726
     - 805.884
     - 0.487
     - 481, 24
     - 4.8
   * - decay
     - large
     - 22,778
     - 0
     - 2,150
     - 30%
     - 479.600
     - 99.611
     - 738.002
     - 50.571
     - 1,190, 84
     - 9.0
   * - ctrl
     - large
     - 29,878
     - 0
     - 4,119
     - 43%
     - 568.374
     - 66.865
     - 737.338
     - 21.419
     - 487, 0
     - 10.1
   * - dma
     - large
     - 54,834
     - 2
     - 7,944
     - 43%
     - 468.118
     - 82.048
     - 721.399
     - 6.137
     - 4,423, 12
     - 15.9
   * - merge
     - reduced
     - 42,954
     - 0
     - 5,654
     - 44%
     - 461.637
     - 51.025
     - 671.428
     - 26.908
     - 4,278, 0
     - 12.6
   * - acct (8873e8c)
     - reduced
     - 89,431
     - 0
     - 12,407
     - 43%
     - 453.1
     - 50.2
     - 1,005.2
     - 23.0
     - not kept
     - over 24.4
   * - frame_stats
     - reduced
     - 44,697
     - 0
     - 5,026
     - 45%
     - 47.082
     - 131.527
     - 687.607
     - 39.838
     - 4,824, 607
     - 11.7
   * - sorter (8873e8c)
     - reduced
     - 114,006
     - 0
     - 15,726
     - 42%
     - 73.9
     - 87.7
     - 695.1
     - 39.3
     - not kept
     - not kept

The thinnest margins are hold at BC. The ingress keeps 0.487 ps from ``u_out.o_valid`` to the output
``o_item_valid``, a register-to-output path where the extracted tree is earlier than repair assumed
(see Hold after routing), so a change to its output stage can take it below zero at the 20 ps
margin. The dma keeps 6.137 ps from ``u_lm_ring.buf_rd_r[6]`` to an address pin of its list-mode
buffer macro. The setup slack of frame_stats at WC (47.082 ps) is on the path from ``i_stats`` into
an adder of its counter bank, which carries the 667 ps input budget, and after global routing this
path had only 0.58 ps.

A whole ``make pnr`` took nine and a half hours on eight cores at 8873e8c, one layout after the
other. A single layout of merge, frame_stats, dma or acct needs from 11.7 GB to over 24 GB, so
``make pnr`` keeps to one layout at a time.

Gate-level simulation
---------------------

``make gate`` runs two checks, one after the other, on the netlist of the small build that
``make synth`` leaves in ``build/synth/top_small/results/asap7/top_small/base/1_2_yosys.v``. Both
take the logic of the standard cells from the ASAP7 RVT files of the platform and the macros from
``dv/common/asap7_macro_models.sv``, without delays, so ``FLOW_HOME`` must be set.
``dv/gate/run_gate.py`` runs them, and ``make gate GATE_ARGS="--only reset"`` or
``GATE_ARGS="--only singles"`` runs one. Each step stops after two hours and each process is
capped at 10 GB of address space (``--timeout``, ``--memory-gb``). The Verilator build does not
start unless 8 GB are available on the machine (``--min-free-gb``), and this counts as a failure.
A missing netlist, tool, cell library or testbench output fails the run too.

Reset from X
~~~~~~~~~~~~

Icarus is four-state, so every flop of the netlist starts at X. ``dv/gate/tb_cbd_gate.sv`` holds
reset for 16 cycles and then plays a scenario of register accesses, ``regs_strobe`` unless
``--reset-scenario`` names another. From the first edge out of reset it fails in any cycle in
which one of these outputs is unknown:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Outputs
     - Known
   * - ``o_link_tready`` (all 8 links)
     - in every cycle
   * - ``o_axil_awready``, ``o_axil_wready``, ``o_axil_bvalid``, ``o_axil_arready``,
       ``o_axil_rvalid``
     - in every cycle
   * - ``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_bready``
     - in every cycle
   * - ``o_axi_awid``, ``o_axi_awsize``, ``o_axi_awburst``, ``o_axi_awcache``, ``o_axi_awprot``,
       ``o_axi_wstrb`` (constants of the DMA)
     - in every cycle
   * - ``o_irq``
     - in every cycle
   * - ``o_axil_bresp``
     - while ``o_axil_bvalid`` is asserted
   * - ``o_axil_rdata``, ``o_axil_rresp``
     - while ``o_axil_rvalid`` is asserted
   * - ``o_axi_awaddr``, ``o_axi_awlen``
     - while ``o_axi_awvalid`` is asserted
   * - ``o_axi_wdata``, ``o_axi_wlast``
     - while ``o_axi_wvalid`` is asserted

This testbench is a small one of its own, because Icarus cannot read the top-level testbench
(classes, queues of structs, concurrent assertions). It drives register accesses only. There is no
host memory behind the AXI4 port, so any burst is an error. A stimulus with link words, sync pulses
or resets fails at load, and one that sets either ring fails at the end. The responses and read
values are compared with the reference model by ``dv/model/check.py``, and the runner hands the
model the netlist's ``FRAME_LEN_MIN`` of 450,000 ticks in place of the 20,000 of the RTL testbench.

Singles in Verilator
~~~~~~~~~~~~~~~~~~~~

Verilator gets the netlist as plain gates and flops. The runner has Yosys read the RVT Liberty
files of the platform at the typical corner (the AO, OA, INVBUF, SIMPLE and SEQ groups), which
turns every cell into the logic of its ``function`` and ``ff`` attributes. Each module of the
netlist (every unit top and ``cbd_top``) is flattened in a Yosys process of its own, followed by
``opt_clean -purge``, so a unit becomes one module of gates and the top keeps the units as
instances. The whole netlist in one process grew past 7.6 GB before it was stopped. The modules are written together
to ``build/gate/verilator/cbd_top_netlist.v``. Nothing is synthesized again and no logic is
simplified. ``opt_clean`` removes only gates without a load and merges wires that are joined, so it
cannot change the value of any port. What it removes is mostly the second flop that Yosys builds
for the inverted state (``IQN``) of every ``DFFHQx4``, whose cell has no pin for it. The macros stay
instances of their models. Any cell left unmapped fails the run, and this is what a clock-gating
cell would do, because the ``ICG`` cells of the library have no function for Yosys to read.

Before it flattens, the runner proves with a SAT miter in Yosys that the Liberty function of every
combinational cell type in the netlist equals the Verilog model of that cell, which is what the
Icarus run simulates. Yosys cannot parse the specify blocks of the models, so it reads copies
without them in ``build/gate/verilator/models/``. The flops are taken from the ``ff`` groups of
the Liberty file alone, because their Verilog models are UDP tables that Yosys cannot read.

``dv/gate/cbd_top_gate.sv`` takes the name ``cbd_top`` and the parameters the top-level testbench
``dv/top/tb_cbd_top.sv`` sets, and instantiates the flattened top ``cbd_top_netlist``. It stops
at time zero unless the parameters are the small build with ``FRAME_LEN_MIN`` 450,000. The
testbench also probes a few unit ports (ingress lanes, start and FIFO RAM ports, merge output and
events, sorter events) for its latency probe, coverage and busy counts. The netlist has them only
as bit vectors under escaped instance names, so the shell ties them to zero. The exception is
the merge to sorter handshake (``o_out_valid``, ``i_out_ready``), which the shell takes from the
merge instance of the netlist, so the sorter stall ticks of the frame record are checked as in
the RTL runs. The gate run measures neither decision latency nor coverage, and the FIFO-full
ticks of the frame record must be zero to pass (they are zero in ``gate_singles`` on the RTL). Everything else is as in the RTL runs: the
detector models, the host model on the AXI4 port, the protocol monitors, and ``dv/model/check.py``
on the words the netlist took.

Verilator is two-state, and every flop starts from a random value (seed 1, as in the RTL runs). So
this run checks that reset brings the netlist from a random state to a working one, and the Icarus
run covers X.

Every scenario in ``dv/tests/cases`` writes frames of 20,000 ticks, which the netlist refuses. The
gate scenario ``gate_singles`` (``dv/gate/gate_singles.scn``) sets ``FRAME_LENGTH`` to 450,000 and
enables links 0, 1, 4 and 5 (``LINK_ENABLE`` 0x33). Frame 0 starts at tick 2,932, Poisson singles
and heartbeats run on the four links until the stop at cycle 9,500, and the stop truncates frame 0,
which becomes the one frame written. The run ends at cycle 24,000, after the frame record has
reached host memory. ``--rtl`` runs the same scenario on the RTL through the build of the top-level
tests, which is how we know the scenario itself is right.

Results
~~~~~~~

The netlist is the ``make synth`` run of ``top_small`` given under Results, on the RTL with the held
ingress drops and the sorter's window fixes, before the last three unit changes listed there. It has 539,918 standard cells and
12 macros. Both checks were run by ``make gate`` on that netlist with the testbench and reference
model of the same revision, and the singles scenario was also run on the RTL with ``--rtl``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``regs_strobe`` from X in Icarus
     - Passes. Every output of the table above known in every cycle from the first edge out of
       reset, 11 register accesses with every response and 10 read values compared with the
       model, 3,012 cycles. Icarus build 183 s at a peak of 5.3 GB, simulation 1,871 s
       (1.6 cycles per second) at 1.9 GB
   * - Cell check
     - Passes. The Liberty functions of the 61 combinational cell types in the netlist equal their
       Verilog models. The only flop type is ``DFFHQx4``
   * - Flattening
     - Passes. 1,297,242 gates, of which 82,723 are flops, in 643 s. The largest process
       (sorter, 305,253 gates) peaked at 1.5 GB
   * - ``gate_singles`` on the netlist in Verilator
     - Passes. 24,040 cycles, 918 words taken, 386 singles, 21 list-mode records and the 160
       records of the one frame, 3 register reads, all compared with the model. The frame has 0
       FIFO-full and 5 sorter stall ticks, and its 8 FIFO-full counters and its sorter stall
       counter equal the testbench count over the frame. Verilator build 1,739 s at a peak of
       6.6 GB with 2 jobs, simulation 186 s (129 cycles per second)
   * - ``gate_singles`` on the RTL (``--rtl``)
     - Passes, with the same counts. RTL build 486 s, simulation 4.6 s

The run times were taken on a machine shared with a layout, another synthesis and the test suite.
The singles run can be started alone once 8 GB are available:

.. code-block:: sh

   make gate GATE_ARGS="--only singles --jobs 2"

Verilator build time
~~~~~~~~~~~~~~~~~~~~

The first singles run gave Verilator the netlist with the Verilog cell models, and it was stopped
after 1,532 s, still in its front end at 5.2 GB. Verilator's time follows the number of signals and
statements it holds after inlining, and it is spread over many passes, so neither the UDPs, the specify blocks
(which it skips) nor the kept unit hierarchy is the cause on its own. We measured this on the
netlist of the control unit (28,007 cells, 4,620 flops) and on the sorter of the large build,
with only Verilator's own step timed:

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Input
     - Size
     - Verilator
     - Peak memory
   * - Control, Verilog cell models
     - 28,007 cells
     - 59 s
     - 0.72 GB
   * - Control, flat, no cleanup
     - 111,991 gates
     - 61 s
     - 0.96 GB
   * - Same, ``-fno-dfg``
     - 111,991 gates
     - 58 s
     - 0.82 GB
   * - Same, ``-O0``
     - 111,991 gates
     - 99 s
     - 1.41 GB
   * - Control, flat, cleaned up
     - 74,744 gates
     - 36 s
     - 0.39 GB
   * - Sorter (large build), flat, cleaned up
     - 381,388 gates
     - 200 s
     - 1.92 GB

No pass took more than 4.1 s of the 59 s of the first row (inlining, scheduling, DFG and emit
each about that). Flattening alone gained nothing, because the unused half of every flop and the
wire names of every former cell stay. The cleanup cut the control unit to 36 s, and the sorter
shows that the time then grows in proportion to the gates. The C++ compile cost more than
Verilator. At the default ``-Os``, gcc built 37 of the sorter's 61 files in 10 minutes with four
jobs, and at ``-O0`` it built the other 24 in 110 s. The machine had a load of about 30 on its
8 cores during these runs.

Not run
-------

- ``make pnr`` as a whole. Layouts of the other units were still waiting for their turn on the
  machine, and ``HOLD_SLACK_MARGIN`` has been through the global routing of decay only.
- Layout of merge, acct, frame_stats and sorter at the large size, and of either build whole.
- Gate-level simulation of a reset in the middle of a run, of DMA back-pressure or errors, of more
  than one frame, and of the large build.
