rtl/cbd_pkg.sv
rtl/cbd_merge_pkg.sv
rtl/common/cbd_time_cmp.sv
rtl/cbd_merge_leaf.sv
dv/merge/tb_cbd_merge_leaf.sv
