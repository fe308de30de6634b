# Simulation of the formal properties: random legal traffic through the proved
# units with the checkers of formal/sva bound, in the simulator and in Verilator.
# The simulator command comes from the tool include as $(call sim_run,SOURCES,TOP,SEED).

BUILD_DIR ?= build
FORMAL_SVA_BUILD := $(BUILD_DIR)/formal/sva
FORMAL_SVA_SEED ?= 1
FORMAL_SVA_TIMEOUT ?= 1200
FORMAL_SVA_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--coverage-line -O1 -CFLAGS -O1

.PHONY: test-formal-sva formal-sva-force

test-formal-sva: $(FORMAL_SVA_BUILD)/sim.result $(FORMAL_SVA_BUILD)/vl.result
	@mkdir -p $(BUILD_DIR)/logs
	@dv/bin/summary.sh $^ | tee $(BUILD_DIR)/logs/test-formal-sva.log

# A run passes only when it exits with zero and its last count line reports no
# failure, so a crash, a time-out or a missing tool counts as a failure.
$(FORMAL_SVA_BUILD)/sim.result: formal-sva-force
	@mkdir -p $(FORMAL_SVA_BUILD)
	$(if $(sim_run),,$(error sim_run is not defined: include the tool settings))
	@timeout $(FORMAL_SVA_TIMEOUT) \
		$(call sim_run,-f formal/sva/tb_formal_sva.f,tb_formal_sva,$(FORMAL_SVA_SEED)) \
		> $(FORMAL_SVA_BUILD)/sim.log 2>&1; \
		dv/bin/verdict.sh $$? $(FORMAL_SVA_BUILD)/sim.log "formal-sva simulator" > $@

$(FORMAL_SVA_BUILD)/vl.result: formal-sva-force
	@mkdir -p $(FORMAL_SVA_BUILD)/vl $(FORMAL_SVA_BUILD)/coverage
	@( verilator $(FORMAL_SVA_VERILATOR_FLAGS) --top-module tb_formal_sva \
		-Mdir $(FORMAL_SVA_BUILD)/vl -o tb_formal_sva -f formal/sva/tb_formal_sva.f \
		&& timeout $(FORMAL_SVA_TIMEOUT) $(FORMAL_SVA_BUILD)/vl/tb_formal_sva \
		+verilator+seed+$(FORMAL_SVA_SEED) \
		+verilator+coverage+file+$(FORMAL_SVA_BUILD)/coverage/formal_sva.dat ) \
		> $(FORMAL_SVA_BUILD)/vl.log 2>&1; \
		dv/bin/verdict.sh $$? $(FORMAL_SVA_BUILD)/vl.log "formal-sva verilator" > $@

formal-sva-force:
