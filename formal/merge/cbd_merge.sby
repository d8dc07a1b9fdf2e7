# Watermark merge at four links on the 16-bit time base of CBD_NARROW_TIME, bounded model checks
# and one proof by induction
# Run from the repository root: sby -f formal/merge/cbd_merge.sby
#   order    singles leave in key order and W never decreases (output always ready)
#   count    no single is made up or released twice (output stalls allowed)
#   release  once o_wmark passes a single its leaf has taken, the root decides on it within 18
#            cycles (leaf latency 12 plus 6), with the output ready and nothing held. Checked
#            from step 20, for a single taken behind o_wmark
#   release_ahead  a single taken at or ahead of o_wmark is decided before o_wmark passes it,
#            which can first happen in step 14
#   mark     by induction, so in every trace: a marked single taken from any link sits in
#            exactly one place of the merge until it leaves as a release or a late event, and
#            leaves once
#   mark_reach  the marked single is released, and is counted late, within depth 20
#   release_reach  both release checks are reached within depth 24

[tasks]
mark mark_cut
order bounded
count bounded
release release_cut
release_ahead ahead_cut
mark_reach mark_cut
release_reach release_cut

[options]
bounded: mode bmc
bounded: depth 20
release: mode bmc
release: depth 24
release_ahead: mode bmc
release_ahead: depth 15
mark: mode prove
mark: depth 1
mark_reach: mode cover
mark_reach: depth 20
release_reach: mode cover
release_reach: depth 24

[engines]
order: abc bmc3
count: smtbmc yices
release: abc bmc3
release_ahead: abc bmc3
mark: smtbmc bitwuzla
mark_reach: btor btormc
release_reach: btor btormc

[script]
order: read_slang -DSYNTHESIS -DFORMAL -DCBD_NARROW_TIME -DORDER_TASK -f cbd_merge_formal.f --top formal_cbd_merge
count: read_slang -DSYNTHESIS -DFORMAL -DCBD_NARROW_TIME -DCOUNT_TASK -f cbd_merge_formal.f --top formal_cbd_merge
release_cut: read_slang -DSYNTHESIS -DFORMAL -DCBD_NARROW_TIME -DRELEASE_TASK -f cbd_merge_formal.f --top formal_cbd_merge
ahead_cut: read_slang -DSYNTHESIS -DFORMAL -DCBD_NARROW_TIME -DRELEASE_TASK -DRELEASE_AHEAD -f cbd_merge_formal.f --top formal_cbd_merge
mark_cut: read_slang -DSYNTHESIS -DFORMAL -DCBD_INVARIANTS -DCBD_NARROW_TIME -DMARK_TASK -f cbd_merge_formal.f --top formal_cbd_merge
prep -top formal_cbd_merge
memory_map
flatten
opt_clean

[files]
rtl/cbd_pkg.sv
rtl/common/cbd_fifo.sv
rtl/common/cbd_time_cmp.sv
rtl/cbd_frame_slot.sv
rtl/cbd_merge_pkg.sv
rtl/cbd_merge_leaf.sv
rtl/cbd_merge_node.sv
rtl/cbd_merge_root.sv
rtl/cbd_merge.sv
formal/merge/formal_cbd_merge.sv

[file cbd_merge_formal.f]
cbd_pkg.sv
cbd_fifo.sv
cbd_time_cmp.sv
cbd_frame_slot.sv
cbd_merge_pkg.sv
cbd_merge_leaf.sv
cbd_merge_node.sv
cbd_merge_root.sv
cbd_merge.sv
formal_cbd_merge.sv
