// Top-level testbench, large build
-f rtl/cbd_common.f
-GNUM_LINKS=32
-GWINDOW_DEPTH=32
-GDELAY_DEPTH=128
-GFRAME_LEN_MIN=20000
dv/common/cbd_axi_mem.sv
dv/top/cbd_stimulus_pkg.sv
dv/top/cbd_detector.sv
dv/top/cbd_axil_master.sv
dv/top/cbd_host.sv
dv/top/cbd_axis_monitor.sv
dv/top/cbd_axil_monitor.sv
dv/top/cbd_axi_monitor.sv
dv/top/cbd_latency_probe.sv
dv/top/cbd_busy_monitor.sv
dv/top/cbd_top_coverage.sv
dv/top/tb_cbd_top.sv
