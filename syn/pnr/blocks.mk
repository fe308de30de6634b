# LAID OUT BLOCKS
# Each block is a synthesized unit of syn/units.mk. A block given SIZES is
# synthesized again with those parameters added, into its own folder, because
# it is past 40,000 cells at full size and too long to lay out whole.
PNR_BLOCKS := \
  lse_misc_node_small \
  lse_io_home \
  lse_io_bridge_small \
  lse_mem_port \
  lse_cluster_port_small \
  lse_xp_corner \
  lse_xp_middle \
  lse_hn_slice_reduced

# Slice 0 of the small build with a quarter of its tracker, an eighth of its
# filter sets and a quarter of its cache sets. Every array wider than the
# flop limit still sits in macros of the same kinds.
lse_hn_slice_reduced_UNIT := lse_hn_slice_small
lse_hn_slice_reduced_SIZES := TrackerEntries=16 SfSets=256 ScSets=128
