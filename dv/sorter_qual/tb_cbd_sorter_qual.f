rtl/cbd_pkg.sv
rtl/cbd_sorter_pkg.sv
rtl/cbd_sorter_qual.sv
dv/sorter_qual/tb_cbd_sorter_qual.sv
