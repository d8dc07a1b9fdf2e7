// Top-level testbench, small build
-f rtl/cbd_common.f
-GNUM_LINKS=8
-GWINDOW_DEPTH=16
-GDELAY_DEPTH=64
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
