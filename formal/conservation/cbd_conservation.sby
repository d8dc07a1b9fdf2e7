# Every single accepted at a link port ends in exactly one outcome, in exactly one frame. The chain task
# runs ingress, merge and sorter together, the other tasks one unit each, deeper. All keep their times
# within 2^15 ticks so that the solver gets past the 56-bit arithmetic.
# Run from the repository root: sby -f formal/conservation/cbd_conservation.sby <task>
#
# chain          at most one outcome per single, stage by stage, outcome codes, close handshake
# sorter         at most one outcome per single, with the slot it came with, and a close marker that
#                leaves after the outcomes of every single of its frame
# merge          at most one release or late event per single, slot of its own frame when in range
# ingress        every single, order drop and dead-tick event matched one for one, in order
# *_reach        the outcomes and markers those checks talk about do occur within the same depth
# ingress_mark   by induction, so in every trace: a marked single taken at the link port sits in
#                exactly one place of the ingress until it leaves, and leaves once
# ingress_drain_reach  a drained ingress with every queue empty after traffic

[tasks]
ingress_drain_reach drain_cut btormc
ingress_mark mark_cut bitwuzla
ingress_mark_reach mark_cut btormc
merge_reach merge_cut yices
ingress ingress_cut abc
merge merge_cut abc
sorter sorter_cut yices
chain chain_cut abc
sorter_reach sorter_cut bitwuzla
chain_reach chain_cut bitwuzla
ingress_reach ingress_cut bitwuzla

[options]
chain: mode bmc
chain: depth 15
sorter: mode bmc
sorter: depth 15
merge: mode bmc
merge: depth 17
ingress: mode bmc
ingress: depth 16
chain_reach: mode cover
chain_reach: depth 15
sorter_reach: mode cover
sorter_reach: depth 15
merge_reach: mode cover
merge_reach: depth 17
ingress_reach: mode cover
ingress_reach: depth 16
ingress_mark: mode prove
ingress_mark: depth 1
ingress_mark_reach: mode cover
ingress_mark_reach: depth 16
ingress_drain_reach: mode cover
ingress_drain_reach: depth 40

[engines]
abc: abc bmc3
yices: smtbmc yices
bitwuzla: smtbmc bitwuzla
btormc: btor btormc

[script]
chain_cut: read_slang -DFORMAL -G IN_ORDER=0 -G TICK_SPAN_W=15 -G FRAME_CHECKS=0 -f chain.f --top formal_cbd_conservation
sorter_cut: read_slang -DFORMAL -G TICK_SPAN_W=15 -f sorter.f --top formal_cbd_conservation_sorter
merge_cut: read_slang -DFORMAL -G TICK_SPAN_W=15 -f merge.f --top formal_cbd_conservation_merge
ingress_cut: read_slang -DFORMAL -G TICK_SPAN_W=15 -f ingress.f --top formal_cbd_conservation_ingress
mark_cut: read_slang -DFORMAL -DCBD_INVARIANTS -G TICK_SPAN_W=15 -G MATCH_CHECKS=0 -f ingress.f --top formal_cbd_conservation_ingress
drain_cut: read_slang -DFORMAL -G TICK_SPAN_W=15 -G DRAIN_COVER=1 -f ingress.f --top formal_cbd_conservation_ingress
prep -auto-top

[files]
rtl/cbd_pkg.sv
rtl/cbd_merge_pkg.sv
rtl/cbd_sorter_pkg.sv
rtl/common/cbd_ram_1r1w.sv
rtl/common/cbd_fifo.sv
rtl/common/cbd_skid.sv
rtl/common/cbd_time_cmp.sv
rtl/cbd_frame_slot.sv
rtl/cbd_link_ingress.sv
rtl/cbd_merge_leaf.sv
rtl/cbd_merge_node.sv
rtl/cbd_merge_root.sv
rtl/cbd_merge.sv
rtl/cbd_sorter_qual.sv
rtl/cbd_sorter_window.sv
rtl/cbd_sorter_delay_line.sv
rtl/cbd_sorter_records.sv
rtl/cbd_sorter_stats.sv
rtl/cbd_sorter.sv
formal/conservation/formal_cbd_conservation_pkg.sv
formal/conservation/formal_cbd_frame_view.sv
formal/conservation/formal_cbd_link_words.sv
formal/conservation/formal_cbd_conservation.sv
formal/conservation/formal_cbd_conservation_sorter.sv
formal/conservation/formal_cbd_conservation_merge.sv
formal/conservation/formal_cbd_conservation_ingress.sv

[file common.f]
cbd_pkg.sv
cbd_ram_1r1w.sv
cbd_fifo.sv
cbd_skid.sv
cbd_time_cmp.sv
cbd_frame_slot.sv
formal_cbd_conservation_pkg.sv
formal_cbd_frame_view.sv

[file chain.f]
-f common.f
cbd_merge_pkg.sv
cbd_sorter_pkg.sv
formal_cbd_link_words.sv
cbd_link_ingress.sv
cbd_merge_leaf.sv
cbd_merge_node.sv
cbd_merge_root.sv
cbd_merge.sv
cbd_sorter_qual.sv
cbd_sorter_window.sv
cbd_sorter_delay_line.sv
cbd_sorter_records.sv
cbd_sorter_stats.sv
cbd_sorter.sv
formal_cbd_conservation.sv

[file sorter.f]
cbd_pkg.sv
cbd_sorter_pkg.sv
cbd_ram_1r1w.sv
cbd_skid.sv
cbd_sorter_qual.sv
cbd_sorter_window.sv
cbd_sorter_delay_line.sv
cbd_sorter_records.sv
cbd_sorter_stats.sv
cbd_sorter.sv
formal_cbd_conservation_sorter.sv

[file merge.f]
-f common.f
cbd_merge_pkg.sv
cbd_merge_leaf.sv
cbd_merge_node.sv
cbd_merge_root.sv
cbd_merge.sv
formal_cbd_conservation_merge.sv

[file ingress.f]
-f common.f
formal_cbd_link_words.sv
cbd_link_ingress.sv
formal_cbd_conservation_ingress.sv
