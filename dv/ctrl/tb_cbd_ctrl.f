dv/ctrl/tb_cbd_ctrl.vlt
rtl/cbd_pkg.sv
rtl/common/cbd_time_cmp.sv
rtl/cbd_ctrl_axil.sv
rtl/cbd_ctrl_regs.sv
rtl/cbd_ctrl_modes.sv
rtl/cbd_ctrl.sv
dv/ctrl/tb_cbd_ctrl.sv
