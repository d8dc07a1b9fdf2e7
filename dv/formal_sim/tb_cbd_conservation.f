rtl/cbd_pkg.sv
rtl/cbd_merge_pkg.sv
rtl/cbd_sorter_pkg.sv
rtl/common/cbd_ram_1r1w.sv
rtl/common/cbd_fifo.sv
rtl/common/cbd_skid.sv
rtl/common/cbd_time_cmp.sv
rtl/cbd_frame_slot.sv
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
formal/conservation/formal_cbd_conservation_pkg.sv
formal/conservation/formal_cbd_frame_view.sv
formal/conservation/formal_cbd_link_words.sv
formal/conservation/formal_cbd_conservation.sv
formal/conservation/formal_cbd_conservation_sorter.sv
formal/conservation/formal_cbd_conservation_merge.sv
formal/conservation/formal_cbd_conservation_ingress.sv
dv/formal_sim/cbd_conservation_sva.sv
dv/formal_sim/cbd_conservation_sorter_sva.sv
dv/formal_sim/cbd_conservation_merge_sva.sv
dv/formal_sim/cbd_conservation_ingress_sva.sv
dv/formal_sim/cbd_merge_order_sva.sv
dv/formal_sim/tb_cbd_conservation.sv
