Synthesis and timing
====================

We synthesize the block with the stock OpenROAD flow scripts on ASAP7 and time the netlist at the
slow corner before placement. The small build goes through whole, at about 380,000 cells. The
large build goes through unit by unit, each unit alone with the large build's parameters, which keeps
every run short. Every run uses the same config (``syn/config.mk``) and constraints
(``syn/constraint.sdc``).

A run has two steps. The flow's ``synth`` target runs Yosys with the slang front end and maps the
netlist onto the slow-corner cells. ``syn/synth_timing.tcl`` then loads the netlist into OpenROAD
with the SDC and reports setup timing at the slow corner. The clock is ideal and there is no wire
delay yet, so layout will lose part of this slack to wires and clock skew.

Running it
----------

``make synth`` needs ``FLOW_HOME`` pointing at the flow scripts. It starts the runs of
``SYNTH_RUNS`` (each ``name:top:build``), ``SYNTH_JOBS`` at a time, and prints one line per run.

.. code-block:: sh

   make synth                                   # every run, four at a time
   make synth SYNTH_JOBS=6
   make synth SYNTH_RUNS=sorter:cbd_sorter:large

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
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``
     - ``2 2``, ``fake.*``

We map with the area script of abc. On frame statistics the speed script took 29 minutes of CPU
time against 6.5 for the area script, and every run meets timing with the area script.
``make synth ABC_AREA=0`` selects the speed script. The file list is ``rtl/cbd_common.f`` followed
by every other ``rtl/cbd_*.sv``, packages first.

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
placement, on the RTL of this revision. Every run meets timing. Slack is given
overall and for paths between registers and macros only.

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
     - 5,553
     - 1
     - 1,076
     - 825
     - 1,450
   * - merge
     - ``cbd_merge``
     - large
     - 229,488
     - 0
     - 29,320
     - 579
     - 1,178
   * - sorter
     - ``cbd_sorter``
     - large
     - 170,234
     - 2
     - 22,062
     - 255
     - 255
   * - acct
     - ``cbd_acct``
     - large
     - 143,229
     - 28
     - 21,491
     - 961
     - 1,404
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
     - 380,022
     - 12
     - 55,553
     - 317
     - 317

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
     - ``i_start`` to ``o_item_ready[0]``
     - ``g_node[24].u_node.g_queue[1].entry_r[230]`` to ``g_node[24].u_node.g_queue[1].entry_r[221]``
   * - sorter
     - ``w_item_r[168]`` to ``u_stats.shares_r[225]``
     - the same
   * - acct
     - ``i_rd_module[3]`` to ``u_counters.u_stream_bank.g_ram[0].u_ram.g_macro.read_done_r``
     - ``u_counters.stream_r[9]`` to ``u_counters.u_stream_bank.g_field[8].g_bank[1].acc_r[165]``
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
     - ``u_sorter.w_latched_r`` to ``u_sorter.u_stats.shares_r[48]``
     - the same

The runs took 2 to 18 minutes each, six at a time on a shared machine with 8 cores. The sorter and
the small build take longest.

Reading the figures
-------------------

A path from an input port carries the 667 ps input budget. Inside the top level these ports are
mostly driven by registers of the neighbouring unit, so such a path gains most of that budget back
(for example ``i_stats`` of frame statistics comes from registers in the sorter). The
register-to-register slack is the figure that layout has to keep. The fakeram and fakeregfile
libraries have one corner only, so macro timing is the same at both corners.

Not run
-------

- Placement, clock tree and routing (``make pnr``), and with them hold timing, the fast corner and
  wire delay.
- The large build as a whole. It is covered unit by unit only, so paths between units of the large
  build are timed only in the small build.
- Simulation of the synthesized netlist.
