// RTL sources in dependency order
rtl/cbd_pkg.sv
rtl/cbd_merge_pkg.sv
rtl/cbd_sorter_pkg.sv
rtl/cbd_decay_tables.sv
rtl/common/cbd_ram_1r1w.sv
rtl/common/cbd_ram_1p.sv
rtl/common/cbd_fifo.sv
rtl/common/cbd_skid.sv
rtl/common/cbd_time_cmp.sv
rtl/cbd_frame_slot.sv
rtl/cbd_counter_bank.sv
rtl/cbd_acct_timebase.sv
rtl/cbd_acct_sequencer.sv
rtl/cbd_acct_counters.sv
rtl/cbd_acct.sv
rtl/cbd_link_ingress.sv
rtl/cbd_merge_leaf.sv
rtl/cbd_merge_node.sv
rtl/cbd_merge_root.sv
rtl/cbd_merge.sv
rtl/cbd_sorter_qual.sv
rtl/cbd_sorter_window.sv
rtl/cbd_sorter_delay_line.sv
rtl/cbd_sorter_records.sv
rtl/cbd_sorter_stats.sv
rtl/cbd_sorter.sv
rtl/cbd_frame_stats.sv
rtl/cbd_serial_mult.sv
rtl/cbd_decay.sv
rtl/cbd_dma_ring.sv
rtl/cbd_dma_issue.sv
rtl/cbd_dma_wdata.sv
rtl/cbd_dma.sv
rtl/cbd_ctrl_axil.sv
rtl/cbd_ctrl_regs.sv
rtl/cbd_ctrl_modes.sv
rtl/cbd_ctrl.sv
rtl/cbd_top.sv
