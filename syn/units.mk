# UNITS SYNTHESIZED ALONE
# Parameters are those the small and large tops give each unit, worked out
# from the placement functions of lse_pkg (node IDs, pages, counts).
SYN_UNITS := \
  lse_xp_corner \
  lse_xp_middle \
  lse_cluster_port_small \
  lse_cluster_port_large \
  lse_mem_port \
  lse_misc_node_small \
  lse_misc_node_large \
  lse_hn_slice_small \
  lse_hn_slice_large \
  lse_hn_atomic \
  lse_io_bridge_small \
  lse_io_bridge_large \
  lse_io_home
SYN_WHOLE := lse_noc_small
SYN_LARGE := lse_noc_large

UNIT_FILES_XP := rtl/common/common.f rtl/xp/xp.f
UNIT_FILES_CP := rtl/common/common.f rtl/cp/cp.f
UNIT_FILES_MP := rtl/common/common.f rtl/mem/mem.f
UNIT_FILES_MISC := rtl/common/common.f rtl/misc/misc.f
UNIT_FILES_HN := rtl/common/common.f rtl/hn/hn.f

# Crosspoint 0 of the small build (four device ports) and crosspoint 5 of the large one (two)
lse_xp_corner_TOP := lse_xp
lse_xp_corner_FILES := $(UNIT_FILES_XP)
lse_xp_corner_PARAMS := X=0 Y=0 Dim=2 DevPorts=4 DevPresent=4'b0111 DevPages=32'h43424140

lse_xp_middle_TOP := lse_xp
lse_xp_middle_FILES := $(UNIT_FILES_XP)
lse_xp_middle_PARAMS := X=1 Y=1 Dim=4 DevPorts=2 DevPresent=4'b0011 DevPages=32'h57565554

# Cluster 0
lse_cluster_port_small_TOP := lse_cluster_port
lse_cluster_port_small_FILES := $(UNIT_FILES_CP)
lse_cluster_port_small_PARAMS := NodeId=7'h00 ClusterIndex=0 Slices=2 SliceIds=56'h00000000001502 MiscId=7'h04 IoHomeId=7'h2C

lse_cluster_port_large_TOP := lse_cluster_port
lse_cluster_port_large_FILES := $(UNIT_FILES_CP)
lse_cluster_port_large_PARAMS := NodeId=7'h00 ClusterIndex=0 Slices=8 SliceIds=56'hf4ea912d4aa102 MiscId=7'h04 IoHomeId=7'h7C

# Memory port 0, the same in both builds
lse_mem_port_TOP := lse_mem_port
lse_mem_port_FILES := $(UNIT_FILES_MP)
lse_mem_port_PARAMS := NodeId=7'h22

lse_misc_node_small_TOP := lse_misc_node
lse_misc_node_small_FILES := $(UNIT_FILES_MISC)
lse_misc_node_small_PARAMS := NodeId=7'h04 Clusters=4 ClusterIds=112'h5021000 Xps=4 IrqSources=16

lse_misc_node_large_TOP := lse_misc_node
lse_misc_node_large_FILES := $(UNIT_FILES_MISC)
lse_misc_node_large_PARAMS := NodeId=7'h04 Clusters=16 ClusterIds=112'hf161c18e141810d121408c101000 Xps=16 IrqSources=50

# Home slice 0
lse_hn_slice_small_TOP := lse_hn_slice
lse_hn_slice_small_FILES := $(UNIT_FILES_HN)
lse_hn_slice_small_PARAMS := NodeId=7'h02 SliceIndex=0 Clusters=4 ClusterIds=112'h5021000 ScSets=512 MemPorts=2 MemIds=42'h522 Slices=2

lse_hn_slice_large_TOP := lse_hn_slice
lse_hn_slice_large_FILES := $(UNIT_FILES_HN)
lse_hn_slice_large_PARAMS := NodeId=7'h02 SliceIndex=0 Clusters=16 ClusterIds=112'hf161c18e141810d121408c101000 ScSets=1024 MemPorts=6 MemIds=42'h2d1ae42b122 Slices=8

# Far-atomic ALU alone, before it is wired into the slice
lse_hn_atomic_TOP := lse_hn_atomic
lse_hn_atomic_FILES := rtl/common/common.f rtl/hn/atomic.f
lse_hn_atomic_PARAMS := TagWidth=6

# I/O bridge 0; the requester address map comes from the cluster port list
UNIT_FILES_IB := $(UNIT_FILES_CP) rtl/io/io_bridge.f

lse_io_bridge_small_TOP := lse_io_bridge
lse_io_bridge_small_FILES := $(UNIT_FILES_IB)
lse_io_bridge_small_PARAMS := NodeId=7'h24 Slices=2 SliceIds=56'h00000000001502 MiscId=7'h04 IoHomeId=7'h2C

lse_io_bridge_large_TOP := lse_io_bridge
lse_io_bridge_large_FILES := $(UNIT_FILES_IB)
lse_io_bridge_large_PARAMS := NodeId=7'h4A Slices=8 SliceIds=56'hf4ea912d4aa102 MiscId=7'h04 IoHomeId=7'h7C

# I/O home of the small build; the large one differs only in its node ID
lse_io_home_TOP := lse_io_home
lse_io_home_FILES := rtl/common/common.f rtl/io/io_home.f
lse_io_home_PARAMS := NodeId=7'h2C

lse_noc_small_TOP := lse_noc_small
lse_noc_small_FILES := rtl/lse_noc_small.f
lse_noc_small_PARAMS :=

lse_noc_large_TOP := lse_noc_large
lse_noc_large_FILES := rtl/lse_noc_large.f
lse_noc_large_PARAMS :=

# The large build in one run, kept for comparison with the build from its units
SYN_LARGE_WHOLE := lse_noc_large_whole
lse_noc_large_whole_TOP := lse_noc_large
lse_noc_large_whole_FILES := rtl/lse_noc_large.f
lse_noc_large_whole_PARAMS :=

# Modules kept as black boxes; the RAM wrappers are built from the platform macros
SYN_MACROS :=

# LARGE BUILD BY UNITS
# These netlists stand for every unit instance of the large build. Each box of
# the top takes the model of the first rule that matches it, written as
# module:instance pattern:unit. The corner crosspoints of the 4x4 mesh are the
# ones with four device ports.
SYN_LARGE_UNITS := \
  lse_hn_slice_large \
  lse_mem_port \
  lse_cluster_port_large \
  lse_xp_middle \
  lse_xp_corner \
  lse_misc_node_large \
  lse_io_bridge_large \
  lse_io_home
SYN_LARGE_BOXES := lse_xp lse_cluster_port lse_mem_port lse_misc_node lse_hn_slice \
  lse_io_bridge lse_io_home
SYN_LARGE_MODELS := \
  lse_xp:g_xp\[(0|3|12|15)\]:lse_xp_corner \
  lse_xp::lse_xp_middle \
  lse_cluster_port::lse_cluster_port_large \
  lse_mem_port::lse_mem_port \
  lse_misc_node::lse_misc_node_large \
  lse_hn_slice::lse_hn_slice_large \
  lse_io_bridge::lse_io_bridge_large \
  lse_io_home::lse_io_home

# The whole large build in one run keeps its units, so each unit shape is
# built once instead of the whole being optimized flat, which ran out of memory.
lse_noc_large_whole_KEEP := $(SYN_LARGE_BOXES)

# LARGE BUILD FROM UNIT NETLISTS
# File lists of each unit box of the large top
lse_xp_BOX_FILES := $(UNIT_FILES_XP)
lse_cluster_port_BOX_FILES := $(UNIT_FILES_CP)
lse_mem_port_BOX_FILES := $(UNIT_FILES_MP)
lse_misc_node_BOX_FILES := $(UNIT_FILES_MISC)
lse_hn_slice_BOX_FILES := $(UNIT_FILES_HN)
lse_io_bridge_BOX_FILES := $(UNIT_FILES_IB)
lse_io_home_BOX_FILES := $(lse_io_home_FILES)
