LSE_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

# Crosspoint 5 of the large build
LSE_SYN_UNIT ?= lse_xp_middle

export PLATFORM = asap7
export DESIGN_NAME = lse_xp
export DESIGN_NICKNAME = $(LSE_SYN_UNIT)

export SYNTH_NETLIST_FILES = $(LSE_ROOT)/build/syn/$(LSE_SYN_UNIT)/lse_xp.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LSE_ROOT)/syn/lse.sdc

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# Nearly half the cells are flip-flops of the channel buffers, which place
# densely but draw many clock and data wires, so the core is kept at half use.
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The crosspoint has over 8,000 port bits, more than every second track of the
# die edge holds, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Port buffers are left out, the crosspoint ports face registers in the next unit.
export DONT_BUFFER_PORTS = 1

# Hold is repaired at the fast corner with a small margin.
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 0
