include syn/pnr/blocks.mk

PNR_DIR := $(abspath $(BUILD_DIR)/pnr)
PNR_SYN_DIR := $(BUILD_DIR)/syn_pnr
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_JOBS ?= 1
PNR_THREADS ?= $(shell nproc)

# A block is its unit synthesized again at the block's sizes, with the inner
# stages that guide the equivalence check of the routed netlist.
pnr_unit = $(or $($(1)_UNIT),$(1))
pnr_top = $($(call pnr_unit,$(1))_TOP)
pnr_syn = $(PNR_SYN_DIR)/$(1)
pnr_params = $(filter-out $(foreach size,$($(1)_SIZES),$(firstword $(subst =, ,$(size)))=%),$($(call pnr_unit,$(1))_PARAMS)) $($(1)_SIZES)
pnr_results = $(PNR_DIR)/results/asap7/$(1)/base

# Taps, fillers and decaps have no pins and no function.
PNR_EQ_IGNORED := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R
PNR_EQ_BUDGET_S ?= 1800

# The tree is built with a skew limit because port delays count from one flop
# of the tree, and the spread of the others is paid at the ports in hold.
PNR_CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -max_skew 40

# The flow runs its steps in order, whatever jobs and keep-going this make was
# given, because some steps leave files that the next step's rules need.
pnr_flow = $(MAKE) -j1 -S --no-print-directory -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_DIR) \
  LSE_PNR_BLOCK=$(1) LSE_PNR_TOP=$(call pnr_top,$(1)) \
  LSE_PNR_NETLIST=$(abspath $(call pnr_syn,$(1))/$(call pnr_top,$(1)).v) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) \
  CTS_ARGS="$(PNR_CTS_ARGS)"

.PHONY: pnr

# EVERY BLOCK
# Each block and its check run even if an earlier one failed. PNR_BLOCKS given
# on the command line lays out those blocks alone. PNR_JOBS blocks run at once,
# each on PNR_THREADS threads.
pnr: platform-check
	@$(foreach block,$(PNR_BLOCKS),$(if $(call pnr_top,$(block)),,\
	  echo "pnr: $(block) is not a unit of syn/units.mk"; exit 1;)) true
	@failed=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-check-,$(PNR_BLOCKS)) || failed=1; \
	python3 tools/pnr_summary.py table $(PNR_DIR) $(PNR_BLOCKS) | tee $(PNR_DIR)/table.txt; \
	exit $$failed

# ONE BLOCK
# The netlist and constraints are handed in as the flow's synthesis results,
# and make is told not to remake them, so the flow's own synthesis never runs.
# The databases of the steps before the final one are deleted once the block
# is reported, because a slice leaves some 13 GB of them.
define pnr_block
.PHONY: pnr-check-$(1) pnr-$(1) pnr-report-$(1) synth-pnr-$(1) equiv-pnr-$(1)

pnr-check-$(1):
	@status=0; \
	$$(MAKE) --no-print-directory pnr-$(1) || status=1; \
	$$(MAKE) --no-print-directory equiv-pnr-$(1) || status=1; \
	exit $$$$status

# The synthesis script alone, without the hold repair and the unit summary
# of make synth: layout repairs hold after its clock tree.
synth-pnr-$(1): platform-check
	@rm -rf $$(call pnr_syn,$(1)) $$(PNR_DIR)/summary_$(1).txt $$(PNR_DIR)/time_$(1).txt \
	  $$(PNR_DIR)/time_synth_$(1).txt $$(PNR_DIR)/equiv_$(1)
	@mkdir -p $$(call pnr_syn,$(1)) $$(PNR_DIR)
	@echo "synth $(1) ($$(call pnr_top,$(1)), $$(call pnr_params,$(1)))"
	@SYN_UNIT=$$(call pnr_unit,$(1)) SYN_TOP=$$(call pnr_top,$(1)) SYN_OUT=$$(call pnr_syn,$(1)) \
	SYN_FILES="$$($$(call pnr_unit,$(1))_FILES)" SYN_PARAMS="$$(call pnr_params,$(1))" \
	SYN_MACROS="$$(SYN_MACROS)" SYN_KEEP="$$($$(call pnr_unit,$(1))_KEEP)" SYN_SDC=$$(SYN_SDC) \
	SYN_RESET=$$(SYN_RESET) SYN_LIBS="$$(ASAP7_WC_LIBS)" SYN_LEFS="$$(ASAP7_LEFS) $$(ASAP7_MACRO_LEFS)" \
	SYN_MACRO_LIBS="$$(ASAP7_MACRO_LIBS)" SYN_WIRE_RC=$$(ASAP7_WIRE_RC) SYN_DONT_USE="$$(ASAP7_DONT_USE)" \
	SYN_THREADS=$$(PNR_THREADS) SYN_EFFORT=$$(SYN_EFFORT) SYN_STAGES=$$(abspath $$(call pnr_syn,$(1)))/stages \
	/usr/bin/time -f "%e s %M KB" -o $$(call pnr_syn,$(1))/time.txt \
	  $$(GATESYN) tools/synth.tcl > $$(call pnr_syn,$(1))/synth.log 2>&1 \
	  || { tail -5 $$(call pnr_syn,$(1))/synth.log; exit 1; }
	@test -f $$(call pnr_syn,$(1))/$$(call pnr_top,$(1)).v -a -d $$(call pnr_syn,$(1))/stages
	@cp $$(call pnr_syn,$(1))/time.txt $$(PNR_DIR)/time_synth_$(1).txt

pnr-$(1): synth-pnr-$(1)
	@rm -rf $$(call pnr_results,$(1)) $$(PNR_DIR)/logs/asap7/$(1) $$(PNR_DIR)/reports/asap7/$(1) $$(PNR_DIR)/summary_$(1).txt
	@mkdir -p $$(call pnr_results,$(1)) $$(PNR_DIR)/logs/asap7/$(1)/base
	@cp $$(call pnr_syn,$(1))/$$(call pnr_top,$(1)).v $$(call pnr_results,$(1))/1_2_yosys.v
	@cp $$(SYN_SDC) $$(call pnr_results,$(1))/1_2_yosys.sdc
	@{ git rev-parse HEAD; git status --porcelain --untracked-files=no -- $$$$(cat $$($$(call pnr_unit,$(1))_FILES)) \
	  | sed 's/^/changed /'; \
	  echo "params $$(call pnr_params,$(1))"; } > $$(PNR_DIR)/source_$(1).txt
	@echo "pnr $(1): log in $$(PNR_DIR)/logs/asap7/$(1)/base"
	@status=0; \
	/usr/bin/time -f "%e s %M KB" -o $$(PNR_DIR)/time_$(1).txt \
	  $$(call pnr_flow,$(1)) -o $$(call pnr_results,$(1))/1_2_yosys.v -o $$(call pnr_results,$(1))/1_2_yosys.sdc \
	  finish > $$(PNR_DIR)/flow_$(1).log 2>&1 || status=$$$$?; \
	$$(MAKE) --no-print-directory pnr-report-$(1) || status=1; \
	find $$(call pnr_results,$(1)) -name '[1-5]_*.odb' -delete; \
	exit $$$$status

# Slack per corner and unrouted nets of the routed design, then the summary,
# which fails on a missing figure, a DRC, an unrouted net or a negative slack.
pnr-report-$(1): platform-check
	@$$(call pnr_flow,$(1)) run RUN_SCRIPT=$(abspath syn/pnr/final_timing.tcl) \
	  RUN_LOG_NAME_STEM=final_timing > $$(PNR_DIR)/final_timing_$(1).log 2>&1 || true
	@python3 tools/pnr_summary.py block $$(PNR_DIR) $(1)

# The routed netlist against the RTL at the block's sizes, with the macros as
# boxes compared at their pins. gatesyn packs the stages of a large design in
# a form that this eqcheck cannot read, so every stage is unpacked to plain
# Verilog. The stages name the macros without defining them, and eqcheck
# leaves out a stage with an undefined module, so each stage also gets the box
# stubs of the reference. eqcheck refuses inputs in its working folder and
# paths through links, so it runs in the real folder with its inputs one level
# down.
equiv-pnr-$(1): platform-check
	@rm -rf $$(PNR_DIR)/equiv_$(1) && mkdir -p $$(PNR_DIR)/equiv_$(1)/in
	@test -f $$(call pnr_results,$(1))/6_final.v || { echo "equiv $(1): no routed netlist"; exit 1; }
	@test -d $$(call pnr_syn,$(1))/stages || { echo "equiv $(1): no synthesis stages"; exit 1; }
	@cp $$(call pnr_results,$(1))/6_final.v $$(PNR_DIR)/equiv_$(1)/in/net.v
	@cp -r $$(call pnr_syn,$(1))/stages $$(PNR_DIR)/equiv_$(1)/in/stages
	@/usr/bin/time -f "ref %e s %M KB" -o $$(PNR_DIR)/equiv_$(1)/time.txt \
	  $$(GATESYN) ref --top $$(call pnr_top,$(1)) $$(addprefix --lib ,$$(ASAP7_WC_LIBS)) \
	  $$(addprefix --blackbox ,$$(ASAP7_MACROS)) --boxes-by-parameters --ignore-assertions \
	  $$(foreach param,$$(call pnr_params,$(1)),-G "$$(param)") \
	  $$(shell grep -hv -e '_chk\.sv' -e '_binds\?\.sv' \
	    $$($$(call pnr_unit,$(1))_FILES)) \
	  -o $$(PNR_DIR)/equiv_$(1)/in/ref.v --findings $$(PNR_DIR)/equiv_$(1)/in/ref.findings \
	  > $$(PNR_DIR)/equiv_$(1)/ref.log 2>&1 || { tail -5 $$(PNR_DIR)/equiv_$(1)/ref.log; exit 1; }
	@for stage in $$$$(find $$(PNR_DIR)/equiv_$(1)/in/stages -name '*.v'); do \
	  python3 tools/unpack_stages.py $$$$stage $$$$stage.plain && \
	  cat $$(PNR_DIR)/equiv_$(1)/in/ref.v.boxes >> $$$$stage.plain && \
	  mv $$$$stage.plain $$$$stage || exit 1; \
	done
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$$(call pnr_top,$(1))'"; \
	  echo "verilog_design2_top: '$$(call pnr_top,$(1))'"; \
	  echo "liberty_files: [$$(subst $$(space),$$(comma)$$(space),$$(strip $$(ASAP7_WC_LIBS)))]"; \
	  echo "ignored_cells: [$$(subst $$(space),$$(comma)$$(space),$$(strip $$(PNR_EQ_IGNORED)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $$(PNR_THREADS)"; \
	  echo "budget_wall_s: $$(PNR_EQ_BUDGET_S)"; \
	} > $$(PNR_DIR)/equiv_$(1)/job.yaml
	@echo "equiv $(1): log in $$(PNR_DIR)/equiv_$(1)/eqcheck.log"
	@cd $$(PNR_DIR)/equiv_$(1) && status=0 && /usr/bin/time -a -f "check %e s %M KB" -o time.txt \
	  $$(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$$$?; \
	echo "exit $$$$status" > result.txt; grep -h "Verdict" eqcheck.log | tee -a result.txt || tail -5 eqcheck.log; \
	exit $$$$status
endef

$(foreach block,$(PNR_BLOCKS),$(eval $(call pnr_block,$(block))))
