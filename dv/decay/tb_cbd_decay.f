rtl/cbd_pkg.sv
rtl/cbd_decay_tables.sv
rtl/cbd_serial_mult.sv
rtl/cbd_decay.sv
dv/decay/tb_cbd_decay.sv
