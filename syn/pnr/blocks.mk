# LAID OUT BLOCKS
# Each block is a synthesized unit of syn/units.mk, with the parameters that
# the small or large build gives it. A block given SIZES is synthesized again
# with those parameters added, because it is past 40,000 cells at full size
# and too long to lay out whole.
PNR_BLOCKS := \
  lse_misc_node_small \
  lse_misc_node_large \
  lse_io_home \
  lse_mem_port \
  lse_cluster_port_small \
  lse_cluster_port_large \
  lse_io_bridge_small \
  lse_io_bridge_large \
  lse_xp_corner \
  lse_xp_middle \
  lse_hn_slice_reduced \
  lse_hn_slice_large_reduced

# Slice 0 of each build with an eighth of its filter sets and a quarter
# (small build) or an eighth (large build) of its cache sets. Every array
# wider than the flop limit still sits in macros of the same kinds. The
# tracker keeps its 64 entries, because entry numbers are six bits wide and a
# smaller tracker would be read past its end where the numbers are not
# checked.
lse_hn_slice_reduced_UNIT := lse_hn_slice_small
lse_hn_slice_reduced_SIZES := SfSets=256 ScSets=128

lse_hn_slice_large_reduced_UNIT := lse_hn_slice_large
lse_hn_slice_large_reduced_SIZES := SfSets=256 ScSets=128
