# Unit testbench of the cluster port. CI runs each seed once in the simulator,
# with the small build's parameters and once with the large build's, and
# test-cp-all adds Verilator for the small build. The simulator command comes from the tool
# include as $(call sim_run,SOURCES,TOP,SEED).

BUILD_DIR ?= build
CP_BUILD := $(BUILD_DIR)/cp
CP_SEEDS ?= 1 2
CP_LARGE_SEEDS ?= 1
CP_TIMEOUT ?= 900
CP_SOURCES := -f rtl/common/common.f -f rtl/cp/cp.f -f dv/common/checkers.f -f dv/cp/checkers.f \
	dv/cp/tb_cp.sv
CP_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--coverage-line --coverage-user -O1 -j $(VERILATOR_JOBS) --top-module tb

CP_RESULTS := $(foreach s,$(CP_SEEDS),$(CP_BUILD)/seed$(s).sim.result) \
	$(foreach s,$(CP_LARGE_SEEDS),$(CP_BUILD)/large$(s).sim.result)
CP_RESULTS_ALL := $(CP_RESULTS) $(foreach s,$(CP_SEEDS),$(CP_BUILD)/seed$(s).vl.result)

UNIT_TESTS += test-cp
MATRIX_TESTS += test-cp-all

.PHONY: test-cp test-cp-all cp-force

# Seeds share one compiled image, so the first seed compiles it before the
# others start.
$(wordlist 2,$(words $(CP_RESULTS)),$(CP_RESULTS)): | $(firstword $(CP_RESULTS))

test-cp: $(CP_RESULTS)
	@dv/bin/summary.sh $^

test-cp-all: $(CP_RESULTS_ALL)
	@dv/bin/summary.sh $^

# A run passes only when it exits with zero and its last count line reports no
# failure, so a crash, a time-out or a missing tool counts as a failure.
$(CP_BUILD)/seed%.sim.result: cp-force
	@mkdir -p $(CP_BUILD)
	$(if $(sim_run),,$(error sim_run is not defined: include the tool settings))
	@timeout $(CP_TIMEOUT) $(call sim_run,$(CP_SOURCES) +seed=$*,tb,$*) \
		> $(CP_BUILD)/seed$*.sim.log 2>&1 && status=0 || status=$$?; \
		dv/bin/verdict.sh $$status $(CP_BUILD)/seed$*.sim.log "cluster port seed $* simulator" > $@

$(CP_BUILD)/large%.sim.result: cp-force
	@mkdir -p $(CP_BUILD)
	$(if $(sim_run),,$(error sim_run is not defined: include the tool settings))
	@timeout $(CP_TIMEOUT) $(call sim_run,$(CP_SOURCES) -G LargeBuild=1 +seed=$*,tb,$*) \
		> $(CP_BUILD)/large$*.sim.log 2>&1 && status=0 || status=$$?; \
		dv/bin/verdict.sh $$status $(CP_BUILD)/large$*.sim.log \
		"cluster port large build seed $* simulator" > $@

# A failed build leaves no binary, so the run that follows fails.
$(CP_BUILD)/vl/tb_cp: $(shell cat rtl/common/common.f rtl/cp/cp.f dv/common/checkers.f \
		dv/cp/checkers.f 2>/dev/null) dv/cp/tb_cp.sv
	@mkdir -p $(CP_BUILD)/vl
	@rm -f $@
	verilator $(CP_VERILATOR_FLAGS) -Mdir $(CP_BUILD)/vl -o tb_cp $(CP_SOURCES) \
		> $(CP_BUILD)/vl_build.log 2>&1 || (tail -n 30 $(CP_BUILD)/vl_build.log; rm -f $@)

$(CP_BUILD)/seed%.vl.result: $(CP_BUILD)/vl/tb_cp cp-force
	@mkdir -p $(COVERAGE_DATA)
	@( test -x $(CP_BUILD)/vl/tb_cp && timeout $(CP_TIMEOUT) $(CP_BUILD)/vl/tb_cp +seed=$* \
		+verilator+coverage+file+$(COVERAGE_DATA)/cp_seed$*.dat ) \
		> $(CP_BUILD)/seed$*.vl.log 2>&1 && status=0 || status=$$?; \
		dv/bin/verdict.sh $$status $(CP_BUILD)/seed$*.vl.log "cluster port seed $* verilator" > $@
