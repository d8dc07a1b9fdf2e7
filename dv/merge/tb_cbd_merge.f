rtl/cbd_pkg.sv
rtl/common/cbd_fifo.sv
rtl/common/cbd_time_cmp.sv
rtl/cbd_frame_slot.sv
rtl/cbd_merge_pkg.sv
rtl/cbd_merge_leaf.sv
rtl/cbd_merge_node.sv
rtl/cbd_merge_root.sv
rtl/cbd_merge.sv
dv/merge/tb_cbd_merge.sv
