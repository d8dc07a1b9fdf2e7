rtl/common/cbd_time_cmp.sv
dv/common/tb_cbd_time_cmp.sv
