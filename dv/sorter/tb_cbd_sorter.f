rtl/cbd_pkg.sv
rtl/common/cbd_ram_1r1w.sv
rtl/common/cbd_skid.sv
rtl/cbd_sorter_pkg.sv
rtl/cbd_sorter_qual.sv
rtl/cbd_sorter_delay_line.sv
rtl/cbd_sorter_window.sv
rtl/cbd_sorter_records.sv
rtl/cbd_sorter_stats.sv
rtl/cbd_sorter.sv
dv/sorter/tb_cbd_sorter.sv
