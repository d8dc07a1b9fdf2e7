rtl/cbd_pkg.sv
rtl/common/cbd_ram_1r1w.sv
rtl/common/cbd_fifo.sv
rtl/common/cbd_time_cmp.sv
rtl/cbd_frame_slot.sv
rtl/cbd_acct_sequencer.sv
rtl/cbd_link_ingress.sv
dv/ingress/tb_cbd_link_ingress.sv
