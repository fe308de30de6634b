include syn/platform.mk
include syn/units.mk

SYN_DIR := $(BUILD_DIR)/syn
SYN_THREADS ?= 4
SYN_EFFORT ?= medium
SYN_SDC := syn/lse.sdc
SYN_RESET := rst_n

GATESYN := gatesyn
LAYPNR := laypnr
EQCHECK := eqcheck

.PHONY: synth synth-large synth-large-whole large-boxes large-models synth-table equiv-xp synth-large-units \
  sta-large

# ONE UNIT
# laypnr repairs the netlist for hold, which synthesis does not time, and
# times it at both corners (hold_repair.tcl). The summary is written whatever
# the outcome, and the target fails on a negative slack or a step that did not
# run.
# On a shared machine the kernel may kill the largest run for memory. A run
# killed so is started again, at most SYN_RETRIES times, and every attempt's
# time is kept. This gatesyn build has no checkpoints, so each attempt starts
# from the sources.
SYN_RETRIES ?= 2

define synth_unit
.PHONY: synth-$(1)
synth-$(1): platform-check
	@mkdir -p $(SYN_DIR)/$(1)
	@rm -f $(SYN_DIR)/$(1)/summary.txt $(SYN_DIR)/$(1)/*.rpt $(SYN_DIR)/$(1)/*.v $(SYN_DIR)/$(1)/time.txt \
	  $(SYN_DIR)/$(1)/synth.log
	@echo "synth $(1) ($($(1)_TOP))"
	@attempt=0; \
	while :; do \
	  status=0; \
	  SYN_UNIT=$(1) SYN_TOP=$($(1)_TOP) SYN_OUT=$(SYN_DIR)/$(1) \
	  SYN_FILES="$($(1)_FILES)" SYN_PARAMS="$($(1)_PARAMS)" \
	  SYN_MACROS="$(SYN_MACROS)" SYN_KEEP="$($(1)_KEEP)" SYN_SDC=$(SYN_SDC) SYN_RESET=$(SYN_RESET) \
	  SYN_LIBS="$$(ASAP7_WC_LIBS)" SYN_LEFS="$$(ASAP7_LEFS) $$(ASAP7_MACRO_LEFS)" \
	  SYN_MACRO_LIBS="$$(ASAP7_MACRO_LIBS)" \
	  SYN_WIRE_RC=$$(ASAP7_WIRE_RC) SYN_DONT_USE="$$(ASAP7_DONT_USE)" \
	  SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT) SYN_STAGES=$(SYN_STAGES_$(1)) \
	  /usr/bin/time -a -f "%e s %M KB" -o $(SYN_DIR)/$(1)/time.txt \
	    $(GATESYN) tools/synth.tcl >> $(SYN_DIR)/$(1)/synth.log 2>&1 || status=$$$$?; \
	  [ $$$$status -eq 137 ] && [ $$$$attempt -lt $(SYN_RETRIES) ] || break; \
	  attempt=$$$$((attempt + 1)); \
	  echo "synth $(1): killed, attempt $$$$((attempt + 1))"; \
	done; \
	if [ $$$$status -eq 0 ]; then \
	  STA_WC_LIBS="$$(ASAP7_WC_LIBS) $$(ASAP7_MACRO_LIBS)" \
	  STA_BC_LIBS="$$(ASAP7_BC_LIBS) $$(ASAP7_MACRO_LIBS)" \
	  STA_LEFS="$$(ASAP7_LEFS) $$(ASAP7_MACRO_LEFS)" STA_DONT_USE="$$(ASAP7_DONT_USE)" \
	  STA_NETLISTS=$(SYN_DIR)/$(1)/$($(1)_TOP).v STA_TOP=$($(1)_TOP) \
	  STA_SDC=$(SYN_SDC) STA_OUT=$(SYN_DIR)/$(1) \
	  $(LAYPNR) -exit tools/netlist_sta.tcl > $(SYN_DIR)/$(1)/sta.log 2>&1 || status=$$$$?; \
	fi; \
	python3 tools/syn_summary.py summary $(SYN_DIR)/$(1) $(1) $($(1)_TOP) $$$$status
endef

# Inner stages guide the equivalence check; they leave the netlist unchanged.
SYN_STAGES_lse_xp_corner := $(SYN_DIR)/lse_xp_corner/stages

$(foreach unit,$(SYN_UNITS) $(SYN_WHOLE) $(SYN_LARGE_WHOLE),$(eval $(call synth_unit,$(unit))))

# EVERY UNIT AND THE SMALL BUILD
# Each unit runs even if an earlier one failed, so the table is complete.
synth: platform-check
	@failed=0; \
	for unit in $(SYN_UNITS) $(SYN_WHOLE) $(SYN_LARGE); do \
	  $(MAKE) --no-print-directory synth-$$unit || failed=1; \
	done; \
	python3 tools/syn_summary.py table $(SYN_DIR) $(SYN_UNITS) $(SYN_WHOLE) $(SYN_LARGE) | tee $(SYN_DIR)/table.txt; \
	exit $$failed

synth-table:
	@python3 tools/syn_summary.py table $(SYN_DIR) $(SYN_UNITS) $(SYN_WHOLE) $(SYN_LARGE)

# The large build in one run is tried alone, under a time and a memory limit,
# so that it cannot take a shared machine down with it.
SYN_LARGE_LIMIT ?= 3600
SYN_LARGE_MEMORY_KB ?= 10000000
synth-large-whole: platform-check
	@status=0; \
	ulimit -v $(SYN_LARGE_MEMORY_KB); \
	timeout $(SYN_LARGE_LIMIT) $(MAKE) --no-print-directory synth-$(SYN_LARGE_WHOLE) || status=$$?; \
	if [ $$status -eq 124 ]; then echo "synth $(SYN_LARGE_WHOLE): stopped after $(SYN_LARGE_LIMIT) s"; fi; \
	exit $$status

# LARGE BUILD FROM ITS UNIT NETLISTS
# The top is synthesized with every unit as a box, one box per parameter set.
# Each box is then synthesized alone against the unit constraints and timed at
# both corners, and the netlists are joined into one. The whole is timed with
# each box as a timing model written from its own netlist, because laypnr
# took 4.7 GB for the 1.7 million cells of the small build and would want some
# 19 GB for the large one flat. No run holds more than one unit.
LARGE_DIR := $(SYN_DIR)/$(SYN_LARGE)
SYN_LARGE_JOBS ?= 2
SYN_LARGE_THREADS ?= 1

-include $(LARGE_DIR)/boxes.mk

# $(call large_box,BOX,MODULE,FILE LISTS,PARAMETERS)
define large_box
mkdir -p $(LARGE_DIR)/boxes/$(1); \
echo "synth $(1) ($(2))"; \
SYN_UNIT=$(1) SYN_TOP=$(2) SYN_OUT=$(LARGE_DIR)/boxes/$(1) \
SYN_FILES="$(3)" SYN_PARAMS="$(4)" SYN_MACROS="$(SYN_MACROS)" \
SYN_SDC=$(SYN_SDC) SYN_RESET=$(SYN_RESET) SYN_LIBS="$(ASAP7_WC_LIBS)" \
SYN_LEFS="$(ASAP7_LEFS) $(ASAP7_MACRO_LEFS)" SYN_MACRO_LIBS="$(ASAP7_MACRO_LIBS)" \
SYN_WIRE_RC=$(ASAP7_WIRE_RC) SYN_DONT_USE="$(ASAP7_DONT_USE)" \
SYN_THREADS=$(SYN_LARGE_THREADS) SYN_EFFORT=$(SYN_EFFORT) \
/usr/bin/time -f "%e s %M KB" -o $(LARGE_DIR)/boxes/$(1)/time.txt \
  $(GATESYN) tools/synth.tcl > $(LARGE_DIR)/boxes/$(1)/synth.log 2>&1; \
sed 's/^module $(2)(/module $(1)(/' $(LARGE_DIR)/boxes/$(1)/$(2).v > $(LARGE_DIR)/boxes/$(1)/$(1).v.part; \
grep -q '^module $(1)(' $(LARGE_DIR)/boxes/$(1)/$(1).v.part; \
mv $(LARGE_DIR)/boxes/$(1)/$(1).v.part $(LARGE_DIR)/boxes/$(1)/$(1).v
endef

# $(call large_box_sta,BOX): hold repair of one box, its hold and ideal-wire
# setup at both corners, and its timing models for the top. The boxes are
# joined into the large build's netlist after their repair.
define large_box_sta
echo "time $(1)"; \
STA_WC_LIBS="$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)" \
STA_BC_LIBS="$(ASAP7_BC_LIBS) $(ASAP7_MACRO_LIBS)" \
STA_LEFS="$(ASAP7_LEFS) $(ASAP7_MACRO_LEFS)" STA_DONT_USE="$(ASAP7_DONT_USE)" \
STA_NETLISTS=$(LARGE_DIR)/boxes/$(1)/$(1).v STA_TOP=$(1) STA_SDC=$(SYN_SDC) \
STA_OUT=$(LARGE_DIR)/boxes/$(1) STA_MODEL_CELL=$(1) \
/usr/bin/time -f "%e s %M KB" -o $(LARGE_DIR)/boxes/$(1)/sta_time.txt \
  $(LAYPNR) -exit tools/box_sta.tcl > $(LARGE_DIR)/boxes/$(1)/sta.log 2>&1; \
test -s $(LARGE_DIR)/boxes/$(1)/$(1)_bc.lib
endef

large-boxes: $(foreach box,$(LARGE_BOXES),$(LARGE_DIR)/boxes/$(box)/$(box).v)

large-models: $(foreach box,$(LARGE_BOXES),$(LARGE_DIR)/boxes/$(box)/$(box)_wc.lib)

synth-large: synth-$(SYN_LARGE)

synth-$(SYN_LARGE): platform-check
	@mkdir -p $(LARGE_DIR)/top
	@rm -f $(LARGE_DIR)/summary.txt $(LARGE_DIR)/*.rpt $(LARGE_DIR)/$(SYN_LARGE).v $(LARGE_DIR)/boxes.*
	@echo "synth $(SYN_LARGE) with its units as boxes"
	@status=0; started=$$(date +%s); \
	sources="$$(python3 tools/large_boxes.py sources $($(SYN_LARGE)_FILES))"; \
	SYN_UNIT=$(SYN_LARGE)_top SYN_TOP=$($(SYN_LARGE)_TOP) SYN_OUT=$(LARGE_DIR)/top \
	SYN_FILES="$($(SYN_LARGE)_FILES)" SYN_PARAMS="" SYN_MACROS="$(SYN_LARGE_BOXES)" \
	SYN_SDC=$(SYN_SDC) SYN_RESET=$(SYN_RESET) SYN_LIBS="$(ASAP7_WC_LIBS)" \
	SYN_LEFS="$(ASAP7_LEFS) $(ASAP7_MACRO_LEFS)" SYN_MACRO_LIBS="$(ASAP7_MACRO_LIBS)" \
	SYN_WIRE_RC=$(ASAP7_WIRE_RC) SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	SYN_THREADS=$(SYN_LARGE_THREADS) SYN_EFFORT=$(SYN_EFFORT) \
	/usr/bin/time -f "%e s %M KB" -o $(LARGE_DIR)/top/time.txt \
	  $(GATESYN) tools/synth.tcl > $(LARGE_DIR)/top/synth.log 2>&1 || status=1; \
	$(GATESYN) ref --top $($(SYN_LARGE)_TOP) --ignore-assertions --boxes-by-parameters \
	  $(addprefix --blackbox ,$(SYN_LARGE_BOXES)) $$sources \
	  -o $(LARGE_DIR)/top/boxes_ref.v > $(LARGE_DIR)/top/ref.log 2>&1 || status=1; \
	python3 tools/large_boxes.py $(LARGE_DIR)/top/boxes_ref.v.boxes $(LARGE_DIR)/boxes.mk \
	  $(foreach module,$(SYN_LARGE_BOXES),$(module)=$(subst $(space),+,$(strip $($(module)_BOX_FILES)))) \
	  || status=1; \
	if [ $$status -eq 0 ]; then \
	  $(MAKE) --no-print-directory -k -j $(SYN_LARGE_JOBS) large-boxes || status=1; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  $(MAKE) --no-print-directory -k -j $(SYN_LARGE_JOBS) large-models || status=1; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  cat $(LARGE_DIR)/top/$($(SYN_LARGE)_TOP).v \
	    $$(sed 's|.*|$(LARGE_DIR)/boxes/&/&.v|' $(LARGE_DIR)/boxes.txt) > $(LARGE_DIR)/$(SYN_LARGE).v; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  echo "time $(SYN_LARGE) with every box as its own model"; \
	  STA_WC_LIBS="$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)" \
	  STA_BC_LIBS="$(ASAP7_BC_LIBS) $(ASAP7_MACRO_LIBS)" \
	  STA_MODELS=$(LARGE_DIR)/boxes STA_NETLISTS=$(LARGE_DIR)/top/$($(SYN_LARGE)_TOP).v \
	  STA_TOP=$($(SYN_LARGE)_TOP) STA_SDC=$(SYN_SDC) STA_OUT=$(LARGE_DIR) \
	  /usr/bin/time -f "%e s %M KB" -o $(LARGE_DIR)/sta_time.txt \
	    $(LAYPNR) -exit tools/large_top_sta.tcl > $(LARGE_DIR)/sta.log 2>&1 || status=1; \
	fi; \
	echo "$$(( $$(date +%s) - started )) s" > $(LARGE_DIR)/wall.txt; \
	python3 tools/syn_summary.py large $(LARGE_DIR) $(SYN_LARGE) $($(SYN_LARGE)_TOP) $$status

# EQUIVALENCE OF THE CORNER CROSSPOINT
# eqcheck refuses inputs in its working folder and paths through links, so it
# runs in the real folder with the netlist, stages and reference one level down.
# Stages that gatesyn packed are unpacked first, because this eqcheck reads
# only plain ones.
EQ_UNIT := lse_xp_corner
EQ_DIR := $(SYN_DIR)/equiv_xp
EQ_BUDGET_S ?= 1800
comma := ,
empty :=
space := $(empty) $(empty)

equiv-xp: platform-check
	@test -f $(SYN_DIR)/$(EQ_UNIT)/lse_xp.v -a -d $(SYN_DIR)/$(EQ_UNIT)/stages \
	  || $(MAKE) --no-print-directory synth-$(EQ_UNIT) || true
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	@cp $(SYN_DIR)/$(EQ_UNIT)/lse_xp.v $(EQ_DIR)/in/net.v
	@cp -r $(SYN_DIR)/$(EQ_UNIT)/stages $(EQ_DIR)/in/stages
	@for stage in $$(find $(EQ_DIR)/in/stages -name '*.v'); do \
	  python3 tools/unpack_stages.py $$stage $$stage.plain && mv $$stage.plain $$stage || exit 1; \
	done
	@$(GATESYN) ref --top lse_xp $(addprefix --lib ,$(ASAP7_WC_LIBS)) \
	  $(addprefix --blackbox ,$(SYN_MACROS)) --boxes-by-parameters --ignore-assertions \
	  $(foreach param,$($(EQ_UNIT)_PARAMS),-G "$(param)") \
	  $(shell grep -hv -e '_chk\.sv' -e '_binds\?\.sv' $($(EQ_UNIT)_FILES)) \
	  -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/in/ref.findings > $(EQ_DIR)/ref.log 2>&1
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'lse_xp'"; \
	  echo "verilog_design2_top: 'lse_xp'"; \
	  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(ASAP7_WC_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(SYN_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	} > $(EQ_DIR)/job.yaml
	@echo "eqcheck $(EQ_UNIT): log in $(EQ_DIR)/eqcheck.log"
	@cd $(EQ_DIR) && status=0 && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$?; \
	grep -h "Verdict" eqcheck.log || tail -5 eqcheck.log; \
	exit $$status

# EQUIVALENCE OF A UNIT'S NETLIST WITH ITS RTL
# equiv-unit-<unit> proves a netlist of a unit equal to the unit's RTL in this
# tree, at its ports, with the RAM macros as boxes. EQ_NETLIST and EQ_STAGES
# default to the unit's own synthesis. Naming a netlist synthesized from an
# earlier tree shows that an RTL change kept the unit's behaviour. Packed
# stages are unpacked, because this eqcheck reads only plain ones. The stages
# name the macros without defining them, so the box ports are added to each
# stage file, or eqcheck leaves the stages out. EQ_UNSET_REGISTERS sets how
# registers without a reset may power up, and a pass under it names it.
EQ_UNIT_DIR = $(SYN_DIR)/equiv_$(1)

define equiv_unit
.PHONY: equiv-unit-$(1)
equiv-unit-$(1): platform-check
	@rm -rf $(call EQ_UNIT_DIR,$(1)) && mkdir -p $(call EQ_UNIT_DIR,$(1))/in
	@netlist=$$$${EQ_NETLIST:-$(SYN_DIR)/$(1)/$($(1)_TOP).v}; \
	stages=$$$${EQ_STAGES:-$(SYN_DIR)/$(1)/stages}; \
	test -f $$$$netlist || { echo "equiv $(1): no netlist $$$$netlist"; exit 1; }; \
	cp $$$$netlist $(call EQ_UNIT_DIR,$(1))/in/net.v; \
	if [ -d $$$$stages ]; then cp -r $$$$stages $(call EQ_UNIT_DIR,$(1))/in/stages; fi
	@$(GATESYN) ref --top $($(1)_TOP) $(addprefix --lib ,$(ASAP7_WC_LIBS)) \
	  $(addprefix --blackbox ,$(ASAP7_MACROS)) --boxes-by-parameters --ignore-assertions \
	  $(foreach param,$($(1)_PARAMS),-G "$(param)") \
	  $$(shell grep -hv -e '_chk\.sv' -e '_binds\?\.sv' $($(1)_FILES)) \
	  -o $(call EQ_UNIT_DIR,$(1))/in/ref.v --findings $(call EQ_UNIT_DIR,$(1))/in/ref.findings \
	  > $(call EQ_UNIT_DIR,$(1))/ref.log 2>&1 || { tail -5 $(call EQ_UNIT_DIR,$(1))/ref.log; exit 1; }
	@if [ -d $(call EQ_UNIT_DIR,$(1))/in/stages ]; then \
	  for stage in $$$$(find $(call EQ_UNIT_DIR,$(1))/in/stages -name '*.v'); do \
	    python3 tools/unpack_stages.py $$$$stage $$$$stage.plain && \
	    { [ ! -s $(call EQ_UNIT_DIR,$(1))/in/ref.v.boxes ] || cat $(call EQ_UNIT_DIR,$(1))/in/ref.v.boxes >> $$$$stage.plain; } && \
	    mv $$$$stage.plain $$$$stage || exit 1; \
	  done; \
	fi
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$($(1)_TOP)'"; \
	  echo "verilog_design2_top: '$($(1)_TOP)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(ASAP7_WC_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "reset: {$(SYN_RESET): 0}"; \
	  echo "reset_cycles: 1"; \
	  $(if $(EQ_UNSET_REGISTERS),echo "unset_registers: $(EQ_UNSET_REGISTERS)";) \
	  if [ -d $(call EQ_UNIT_DIR,$(1))/in/stages ]; then echo "hints: ['in/stages']"; fi; \
	  echo "threads: $(SYN_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	} > $(call EQ_UNIT_DIR,$(1))/job.yaml
	@echo "eqcheck $(1): log in $(call EQ_UNIT_DIR,$(1))/eqcheck.log"
	@cd $(call EQ_UNIT_DIR,$(1)) && status=0 && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$$$?; \
	echo "exit $$$$status" > result.txt; grep -h "Verdict" eqcheck.log | tee -a result.txt || tail -5 eqcheck.log; \
	exit $$$$status
endef

$(foreach unit,$(SYN_UNITS),$(eval $(call equiv_unit,$(unit))))

# LARGE BUILD BY UNITS
# The large build does not fit the machine whole. Each unit of it is
# synthesized once and written as a timing model, the top is synthesized with
# its units as boxes, and each box is timed as the model of its unit.
MODELS_DIR := $(SYN_DIR)/lse_noc_large_units

synth-large-units: platform-check
	@failed=0; \
	for unit in $(SYN_LARGE_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit || failed=1; \
	done; \
	$(MAKE) --no-print-directory sta-large || failed=1; \
	python3 tools/syn_summary.py table $(SYN_DIR) $(SYN_LARGE_UNITS) lse_noc_large_units \
	  | tee $(SYN_DIR)/table_large.txt; \
	exit $$failed

sta-large: platform-check
	@mkdir -p $(MODELS_DIR)
	@rm -rf $(MODELS_DIR)/models $(MODELS_DIR)/summary.txt $(MODELS_DIR)/*.rpt
	@status=0; \
	$(foreach unit,$(SYN_LARGE_UNITS), \
	  echo "model $(unit)"; \
	  STA_WC_LIBS="$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)" \
	  STA_NETLISTS=$(SYN_DIR)/$(unit)/$($(unit)_TOP).v STA_TOP=$($(unit)_TOP) STA_SDC=$(SYN_SDC) \
	  STA_MODEL=$(SYN_DIR)/$(unit)/$(unit)_model.lib STA_MODEL_CELL=$(unit) \
	  $(LAYPNR) -exit tools/unit_model.tcl > $(SYN_DIR)/$(unit)/model.log 2>&1 || status=1;) \
	echo "synth lse_noc_large with its units as boxes"; \
	SYN_UNIT=lse_noc_large_units SYN_TOP=lse_noc_large SYN_OUT=$(MODELS_DIR) \
	SYN_FILES="$(lse_noc_large_FILES)" SYN_PARAMS="" SYN_MACROS="$(SYN_LARGE_BOXES)" \
	SYN_SDC=$(SYN_SDC) SYN_RESET=$(SYN_RESET) SYN_LIBS="$(ASAP7_WC_LIBS)" \
	SYN_LEFS="$(ASAP7_LEFS) $(ASAP7_MACRO_LEFS)" SYN_MACRO_LIBS="$(ASAP7_MACRO_LIBS)" \
	SYN_WIRE_RC=$(ASAP7_WIRE_RC) SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT) \
	/usr/bin/time -f "%e s %M KB" -o $(MODELS_DIR)/time.txt \
	  $(GATESYN) tools/synth.tcl > $(MODELS_DIR)/synth.log 2>&1 || status=1; \
	python3 tools/box_models.py $(MODELS_DIR)/lse_noc_large.v $(SYN_DIR) $(MODELS_DIR)/models \
	  "$(SYN_LARGE_MODELS)" > $(MODELS_DIR)/models.log || status=1; \
	echo "time lse_noc_large from its unit models"; \
	STA_WC_LIBS="$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)" STA_MODELS=$(MODELS_DIR)/models \
	STA_NETLISTS=$(MODELS_DIR)/lse_noc_large.v STA_TOP=lse_noc_large STA_SDC=$(SYN_SDC) \
	STA_OUT=$(MODELS_DIR) $(LAYPNR) -exit tools/top_sta.tcl > $(MODELS_DIR)/sta.log 2>&1 || status=1; \
	python3 tools/syn_summary.py top $(MODELS_DIR) lse_noc_large_units lse_noc_large $$status
