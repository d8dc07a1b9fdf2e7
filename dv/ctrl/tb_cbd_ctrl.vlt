`verilator_config

// The counter test forces a count just below saturation, which Verilator sees as a second driver
lint_off -rule MULTIDRIVEN -file "*rtl/cbd_ctrl_regs.sv" -match "*records_lost_r*"
lint_off -rule MULTIDRIVEN -file "*rtl/cbd_ctrl_regs.sv" -match "*malformed_r*"
