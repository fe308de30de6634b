# GATE-LEVEL RUNS OF THE SMALL BUILD
# The synthesized netlist runs in the simulator with the platform's cell
# models, timing off, and the project's models of the RAM macros. Flops start
# unknown, since the simulator is four-state and the cell models set none.
GLS_DIR := $(BUILD_DIR)/gls
GLS_NETLIST = $(SYN_DIR)/lse_noc_small/lse_noc_small.v
GLS_TEST ?= sharing
GLS_SEED ?= 1
GLS_TIMEOUT ?= 3600
GLS_RVT_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)
GLS_CELLS = $(GLS_RVT_CELLS) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MACRO_MODELS := $(wildcard rtl/common/fake*.sv)
GLS_FILES = rtl/common/lse_pkg.sv rtl/common/lse_secded_pkg.sv $(GLS_MACRO_MODELS) \
  $(GLS_CELLS) $(GLS_NETLIST)
GLS_FLAGS := $(SIM_FLAGS) -nospecify +define+LSE_GLS

.PHONY: gls gls-xstart gls-netlist

gls-netlist: platform-check
	@test -n "$(GLS_RVT_CELLS)" -a -f $(lastword $(GLS_CELLS)) \
	  || { echo "FLOW_HOME=$(FLOW_HOME): no RVT cell models in platforms/asap7/verilog/stdcell"; exit 1; }
	@test -f $(GLS_NETLIST) || $(MAKE) --no-print-directory synth-lse_noc_small || test -f $(GLS_NETLIST)

# One top-level test of dv/top on the netlist, judged by its own summary line.
gls: gls-netlist
	@mkdir -p $(GLS_DIR)
	@echo "gls $(GLS_TEST): log in $(GLS_DIR)/$(GLS_TEST).log"
	@status=0; \
	/usr/bin/time -f "%e s %M KB" -o $(GLS_DIR)/$(GLS_TEST).time \
	  timeout $(GLS_TIMEOUT) $(SIM) $(GLS_FLAGS) $(GLS_FILES) -f dv/env/env.f +incdir+dv/top \
	  dv/top/tb_top.sv --top tb --seed $(GLS_SEED) +test=$(GLS_TEST) +seed=$(GLS_SEED) \
	  > $(GLS_DIR)/$(GLS_TEST).log 2>&1 || status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(GLS_DIR)/$(GLS_TEST).log | tail -1 || true); \
	[ $$status -ne 124 ] || echo "stopped after $(GLS_TIMEOUT) s"; \
	echo "exit $$status: $${summary:-no summary}"; \
	[ $$status -eq 0 ] && [[ "$$summary" == *" 0 failed" ]]

# Reset from unknown flops, with the known-output checker bound to the netlist.
gls-xstart: gls-netlist
	@mkdir -p $(GLS_DIR)
	@echo "gls-xstart: log in $(GLS_DIR)/xstart.log"
	@status=0; \
	/usr/bin/time -f "%e s %M KB" -o $(GLS_DIR)/xstart.time \
	  timeout $(GLS_TIMEOUT) $(SIM) $(GLS_FLAGS) $(GLS_FILES) \
	  dv/gls/lse_gls_xcheck.sv dv/gls/lse_gls_bind.sv dv/gls/tb_gls_xstart.sv \
	  --top tb_gls_xstart --seed $(GLS_SEED) > $(GLS_DIR)/xstart.log 2>&1 || status=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(GLS_DIR)/xstart.log | tail -1 || true); \
	[ $$status -ne 124 ] || echo "stopped after $(GLS_TIMEOUT) s"; \
	echo "exit $$status: $${summary:-no summary}"; \
	[ $$status -eq 0 ] && [[ "$$summary" == *" 0 failed" ]]
