rtl/common/cbd_ram_1r1w.sv
rtl/common/cbd_ram_1p.sv
dv/common/tb_cbd_ram.sv
