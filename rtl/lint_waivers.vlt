`verilator_config

// Each waiver has its reason on the line above it.

// A tiled RAM macro pads its last tile, and the padding bits are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cbd_ram_1*.sv" -match "*macro_rd_data*"
