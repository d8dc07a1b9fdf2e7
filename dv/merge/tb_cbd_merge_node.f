rtl/cbd_pkg.sv
rtl/cbd_merge_pkg.sv
rtl/cbd_merge_node.sv
dv/merge/tb_cbd_merge_node.sv
