rtl/common/cbd_fifo.sv
dv/common/tb_cbd_fifo.sv
