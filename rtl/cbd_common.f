// RTL sources in dependency order
rtl/cbd_pkg.sv
rtl/common/cbd_ram_1r1w.sv
rtl/common/cbd_ram_1p.sv
rtl/common/cbd_fifo.sv
rtl/common/cbd_skid.sv
rtl/common/cbd_time_cmp.sv
