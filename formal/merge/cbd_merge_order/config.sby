# Watermark merge at four links, bounded model checks
# order: singles leave in key order, W never decreases, nothing is made up or duplicated
# release: the tagged single leaves within the release bound once every other link is past it

[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL cbd_pkg_narrow.sv cbd_fifo.sv cbd_time_cmp.sv cbd_frame_slot.sv cbd_merge_pkg.sv cbd_merge_leaf.sv cbd_merge_node.sv cbd_merge_root.sv cbd_merge.sv formal_cbd_merge.sv --top formal_cbd_merge
prep -top formal_cbd_merge
flatten
opt_clean

[files]
cbd_pkg_narrow.sv
../../rtl/common/cbd_fifo.sv
../../rtl/common/cbd_time_cmp.sv
../../rtl/cbd_frame_slot.sv
../../rtl/cbd_merge_pkg.sv
../../rtl/cbd_merge_leaf.sv
../../rtl/cbd_merge_node.sv
../../rtl/cbd_merge_root.sv
../../rtl/cbd_merge.sv
formal_cbd_merge.sv
