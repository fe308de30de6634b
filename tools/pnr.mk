PNR_DIR := $(abspath $(BUILD_DIR)/pnr)
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_UNIT ?= lse_xp_middle
PNR_THREADS ?= 4
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base

# The floorplan hook has laypnr give the port clock of the constraints the
# latency of the built clock tree at every step.
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_DIR) LSE_SYN_UNIT=$(PNR_UNIT) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) \
  POST_FLOORPLAN_TCL=$(abspath tools/pnr_align_clocks.tcl)

.PHONY: pnr pnr-report

# The netlist and constraints are handed in as the flow's synthesis results,
# and make is told not to remake them, so the flow's own synthesis never runs.
pnr:
	@test -f $(SYN_DIR)/$(PNR_UNIT)/lse_xp.v || $(MAKE) --no-print-directory synth-$(PNR_UNIT)
	@mkdir -p $(PNR_RESULTS) $(PNR_DIR)/logs/asap7/$(PNR_UNIT)/base
	@cp $(SYN_DIR)/$(PNR_UNIT)/lse_xp.v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr $(PNR_UNIT): log in $(PNR_DIR)/logs/asap7/$(PNR_UNIT)/base"
	@status=0; \
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	  finish > $(PNR_DIR)/flow_$(PNR_UNIT).log 2>&1 || status=$$?; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

# Slack per corner on the routed design, then the summary, which fails on any
# DRC, unrouted net or negative slack.
pnr-report:
	@$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/final_timing.tcl) \
	  RUN_LOG_NAME_STEM=final_timing > $(PNR_DIR)/final_timing_$(PNR_UNIT).log 2>&1 || true
	@python3 tools/pnr_summary.py $(PNR_DIR) $(PNR_UNIT)
