# Top-level tests and the testbench self-test.

DV_BUILD := $(BUILD_DIR)/dv
DV_SEED ?= 1
DV_RUN = DV_BUILD=$(DV_BUILD) SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" bash dv/top/run_tests.sh

# The first five need no home slice.
TOP_TESTS_BASIC := startup discovery unmapped link domain
TOP_TESTS_SLICE := coherent sharing evict_wb random retry backpressure reset_mid mem_errors \
  snoop_wb_race backinv_race retry_leave ce_victim dvm_sync latency throughput
TOP_TESTS := $(TOP_TESTS_BASIC) $(TOP_TESTS_SLICE)

# Tests expected to pass now. A test joins this list once it passes and stays.
TOP_TESTS_PASSING := startup unmapped link domain dvm_sync coherent sharing evict_wb retry \
  mem_errors snoop_wb_race backinv_race retry_leave latency throughput random backpressure \
  reset_mid

.PHONY: test-top test-top-all test-dv-env test-top-coverage

UNIT_TESTS += test-top

test-dv-env:
	@mkdir -p $(DV_BUILD)/env
	@echo "testbench self-test (verilator)"
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 0 \
	  --top-module tb_env rtl/common/lse_pkg.sv -f dv/env/env.f dv/env/tb_env.sv \
	  --Mdir $(DV_BUILD)/env/vlt > $(DV_BUILD)/env/vlt_build.log 2>&1 \
	  || { tail -30 $(DV_BUILD)/env/vlt_build.log; exit 1; }
	@$(DV_BUILD)/env/vlt/Vtb_env > $(DV_BUILD)/env/vlt_run.log 2>&1 \
	  || { tail -30 $(DV_BUILD)/env/vlt_run.log; exit 1; }
	@grep -E '^[0-9]+ passed, 0 failed' $(DV_BUILD)/env/vlt_run.log
	@echo "testbench self-test (simulator)"
	@$(SIM) $(SIM_FLAGS) rtl/common/lse_pkg.sv -f dv/env/env.f dv/env/tb_env.sv --top tb_env \
	  --seed $(DV_SEED) > $(DV_BUILD)/env/sim_run.log 2>&1 \
	  || { tail -30 $(DV_BUILD)/env/sim_run.log; exit 1; }
	@grep -E '^[0-9]+ passed, 0 failed' $(DV_BUILD)/env/sim_run.log

test-top: test-dv-env
ifneq ($(strip $(TOP_TESTS_PASSING)),)
	@$(DV_RUN) small verilator $(DV_SEED) $(TOP_TESTS_PASSING)
	@$(DV_RUN) small sim $(DV_SEED) $(TOP_TESTS_PASSING)
	@RANDOM_START="$(call SIM_RANDOM_START,7,lse_noc_small)" $(DV_RUN) small sim 7 startup random_init
	@$(DV_RUN) large sim $(DV_SEED) random
endif

# Everything, failing tests included: both simulators, a two-state random
# start, and the random traffic on the large build. Runs on after a failure
# and fails at the end.
test-top-all: test-dv-env
	@status=0; \
	$(DV_RUN) small verilator $(DV_SEED) $(TOP_TESTS) || status=1; \
	$(DV_RUN) small sim $(DV_SEED) $(TOP_TESTS) || status=1; \
	RANDOM_START="$(call SIM_RANDOM_START,7,lse_noc_small)" \
	  $(DV_RUN) small sim 7 startup random_init || status=1; \
	$(DV_RUN) large verilator $(DV_SEED) random || status=1; \
	$(DV_RUN) large sim $(DV_SEED) random || status=1; \
	exit $$status

test-top-coverage:
	@verilator_coverage --write $(DV_BUILD)/cov/merged.dat $(DV_BUILD)/cov/*.dat
	@verilator_coverage --annotate $(DV_BUILD)/cov/annotated $(DV_BUILD)/cov/merged.dat | tail -3
