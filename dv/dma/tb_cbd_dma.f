rtl/cbd_pkg.sv
rtl/common/cbd_fifo.sv
rtl/common/cbd_ram_1r1w.sv
rtl/cbd_dma_ring.sv
rtl/cbd_dma_issue.sv
rtl/cbd_dma_wdata.sv
rtl/cbd_dma.sv
dv/common/cbd_axi_mem.sv
dv/dma/tb_cbd_dma.sv
