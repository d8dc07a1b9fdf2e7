rtl/common/cbd_skid.sv
dv/common/tb_cbd_skid.sv
