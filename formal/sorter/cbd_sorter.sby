# Coincidence sorter at 4 links, a 4-entry window and an 8-entry delay line
# pairs: no pair of two tagged singles is counted as both prompt and delayed, bounded at 18 cycles
# reach: each kind of pair of the tagged singles does occur within that bound
# Run from the repository root: sby -f formal/sorter/cbd_sorter.sby <task>

[tasks]
pairs
reach

[options]
pairs: mode bmc
reach: mode cover
depth 18

[engines]
pairs: abc bmc3
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL cbd_pkg.sv cbd_ram_1r1w.sv cbd_skid.sv cbd_sorter_pkg.sv cbd_sorter_qual.sv cbd_sorter_delay_line.sv cbd_sorter_window.sv cbd_sorter_records.sv cbd_sorter_stats.sv cbd_sorter.sv formal_cbd_sorter.sv --top formal_cbd_sorter
prep -top formal_cbd_sorter

[files]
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
formal/sorter/formal_cbd_sorter.sv
