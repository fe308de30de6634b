# Top-level tests and the testbench self-test.

DV_BUILD := $(BUILD_DIR)/dv
DV_SEED ?= 1
DV_JOBS ?= $(CI_JOBS)
DV_TIMEOUT ?= 1800
# Half the cores build, because each compiler of the testbench can take 2 GB.
# Two cores build with both.
DV_BUILD_JOBS ?= $(shell echo $$(( $(CI_JOBS) <= 2 ? $(CI_JOBS) : ($(CI_JOBS) + 1) / 2 )))
# CPU seconds of each test in Verilator, from which the longest start first
DV_TIMES := dv/top/test_times.tsv
DV_ENV = DV_BUILD=$(DV_BUILD) COVERAGE_DIR=$(COVERAGE_DATA) VERILATOR_JOBS=$(DV_BUILD_JOBS) \
  TEST_TIMEOUT=$(DV_TIMEOUT) TEST_TIMES=$(DV_TIMES) SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)"
DV_RUN = $(DV_ENV) TEST_JOBS=$(DV_JOBS) bash dv/top/run_tests.sh
# One simulator run at a time, so that the later runs start from the image
# that the first one left in the simulator's cache.
DV_RUN_SERIAL = $(DV_ENV) TEST_JOBS=1 bash dv/top/run_tests.sh

# The first five need no home slice.
TOP_TESTS_BASIC := startup discovery unmapped link domain
TOP_TESTS_SLICE := coherent sharing evict_wb random retry backpressure reset_mid mem_errors \
  snoop_wb_race backinv_race retry_leave ce_victim dvm_sync latency throughput \
  cluster_reset cluster_reset_fault
TOP_TESTS := $(TOP_TESTS_BASIC) $(TOP_TESTS_SLICE)
TOP_TESTS += io_regs io_home_cluster io_basic io_random io_dma io_order io_fifo io_cross \
  io_errors io_exclusive io_reset io_large io_retry
TOP_TESTS += atom_model atom_checker atom_counters atom_cas_lock excl_loop atom_store atom_load \
  atom_swap atom_compare atom_illegal atom_stash atom_partition
TOP_TESTS += iso_recovery iso_stall iso_dct err_single err_double_data err_tag_clean err_tag_dirty \
  err_filter err_hdr_parity err_data_parity err_inject
TOP_TESTS += home_map req_map xp_counters xp_unroutable slice_regs unmapped_ops dvm_flood \
  unit_counters cov_snoops cov_mem_write_errors
TOP_TESTS += atom_unmapped atom_lost atom_cancel iso_rebuild
TOP_TESTS += cov_per_write_errors
TOP_TESTS += cov_clean_copyback cov_nsd_owner
TOP_TESTS += sf_set_pressure
TOP_TESTS += grant_order class_min plru_victim
TOP_TESTS += dvm_entries mem_bandwidth grant_pairs
TOP_TESTS += copyback_lost_way stash_pending_wb pcrd_return_class

# Tests expected to pass now. A test joins this list once it passes and stays.
TOP_TESTS_PASSING := startup unmapped link domain dvm_sync coherent sharing evict_wb retry \
  mem_errors snoop_wb_race backinv_race retry_leave latency throughput random backpressure \
  reset_mid discovery
TOP_TESTS_PASSING += io_regs io_home_cluster io_basic io_dma io_order io_fifo io_cross io_errors \
  io_exclusive io_reset io_large io_retry
TOP_TESTS_PASSING += atom_model atom_checker
TOP_TESTS_PASSING += ce_victim iso_stall err_single err_double_data err_tag_clean err_tag_dirty \
  err_filter err_data_parity err_inject iso_recovery
TOP_TESTS_PASSING += io_random err_hdr_parity home_map req_map xp_counters xp_unroutable \
  slice_regs unmapped_ops dvm_flood unit_counters
TOP_TESTS_PASSING += atom_counters atom_cas_lock atom_store atom_load atom_swap atom_compare \
  atom_illegal excl_loop atom_stash atom_partition iso_dct
TOP_TESTS_PASSING += atom_unmapped atom_lost atom_cancel iso_rebuild cov_snoops cov_mem_write_errors
TOP_TESTS_PASSING += cov_per_write_errors
TOP_TESTS_PASSING += cov_nsd_owner cov_clean_copyback sf_set_pressure
TOP_TESTS_PASSING += grant_order plru_victim class_min cluster_reset cluster_reset_fault
TOP_TESTS_PASSING += dvm_entries grant_pairs copyback_lost_way stash_pending_wb pcrd_return_class

# The large build's tests in CI: random traffic, and the grants of more home
# and class pairs than the small build has.
TOP_CI_LARGE := random grant_pairs

# Tests that apply to the large build and pass there in the simulator. The
# test plan gives the reason for each passing test left out.
TOP_TESTS_LARGE := $(filter-out throughput,$(TOP_TESTS_PASSING))

.PHONY: test-top test-top-all test-dv-env test-dv-env-all dv-env-sim dv-env-verilator \
  test-top-coverage test-top-times

UNIT_TESTS += test-top
MATRIX_TESTS += test-top-all

dv-env-verilator:
	@mkdir -p $(DV_BUILD)/env
	@echo "testbench self-test (verilator)"
	@rm -f $(DV_BUILD)/env/vlt/Vtb_env
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(VERILATOR_JOBS) \
	  --top-module tb_env rtl/common/lse_pkg.sv -f dv/env/env.f dv/env/tb_env.sv \
	  --Mdir $(DV_BUILD)/env/vlt > $(DV_BUILD)/env/vlt_build.log 2>&1 \
	  || { tail -30 $(DV_BUILD)/env/vlt_build.log; exit 1; }
	@$(DV_BUILD)/env/vlt/Vtb_env > $(DV_BUILD)/env/vlt_run.log 2>&1 \
	  || { tail -30 $(DV_BUILD)/env/vlt_run.log; exit 1; }
	@grep -E '^[0-9]+ passed, 0 failed' $(DV_BUILD)/env/vlt_run.log

dv-env-sim:
	@mkdir -p $(DV_BUILD)/env
	@echo "testbench self-test (simulator)"
	@$(SIM) $(SIM_FLAGS) rtl/common/lse_pkg.sv -f dv/env/env.f dv/env/tb_env.sv --top tb_env \
	  --seed $(DV_SEED) > $(DV_BUILD)/env/sim_run.log 2>&1 \
	  || { tail -30 $(DV_BUILD)/env/sim_run.log; exit 1; }
	@grep -E '^[0-9]+ passed, 0 failed' $(DV_BUILD)/env/sim_run.log

test-dv-env: dv-env-sim

test-dv-env-all: dv-env-sim dv-env-verilator

# Each run's own summary goes to a file of its own, so that the closing line
# adds up every run.
DV_SUMMARY = $(DV_BUILD)/summary

# CI runs the small build's tests in Verilator, for coverage, and the random
# start and the large build in the simulator. The four parts run side by side
# under make -j, each into its own summary, so the simulator runs go on while
# Verilator compiles.
TOP_CI_PARTS := top-env
ifneq ($(strip $(TOP_TESTS_PASSING)),)
TOP_CI_PARTS += top-small-verilator top-random-start top-large-sim
endif

.PHONY: $(TOP_CI_PARTS)

test-top: $(TOP_CI_PARTS)
	@bash dv/bin/log_summary.sh $(patsubst top-%,$(DV_SUMMARY)/%.log,$(TOP_CI_PARTS))

top-env:
	@mkdir -p $(DV_SUMMARY)
	@rm -f $(DV_SUMMARY)/env.log
	@{ $(MAKE) --no-print-directory test-dv-env || echo "0 passed, 1 failed"; } \
	  | tee $(DV_SUMMARY)/env.log

top-small-verilator:
	@mkdir -p $(DV_SUMMARY)
	@rm -f $(DV_SUMMARY)/small-verilator.log
	@$(DV_RUN) small verilator $(DV_SEED) $(TOP_TESTS_PASSING) | tee $(DV_SUMMARY)/small-verilator.log || true

top-random-start:
	@mkdir -p $(DV_SUMMARY)
	@rm -f $(DV_SUMMARY)/random-start.log
	@RANDOM_START="$(call SIM_RANDOM_START,7,lse_noc_small)" \
	  $(DV_RUN_SERIAL) small sim 7 startup random_init | tee $(DV_SUMMARY)/random-start.log || true

top-large-sim:
	@mkdir -p $(DV_SUMMARY)
	@rm -f $(DV_SUMMARY)/large-sim.log
	@$(DV_RUN) large sim $(DV_SEED) $(TOP_CI_LARGE) | tee $(DV_SUMMARY)/large-sim.log || true

# Everything, failing tests included: both simulators, a two-state random
# start, and the random traffic on the large build.
test-top-all:
	@mkdir -p $(DV_SUMMARY)
	@rm -f $(DV_SUMMARY)/*.log
	@{ $(MAKE) --no-print-directory dv-env-sim || echo "0 passed, 1 failed"; } \
	  | tee $(DV_SUMMARY)/env_sim.log
	@{ $(MAKE) --no-print-directory dv-env-verilator || echo "0 passed, 1 failed"; } \
	  | tee $(DV_SUMMARY)/env_verilator.log
	@$(DV_RUN) small verilator $(DV_SEED) $(TOP_TESTS) | tee $(DV_SUMMARY)/small_verilator.log || true
	@$(DV_RUN) small sim $(DV_SEED) $(TOP_TESTS) | tee $(DV_SUMMARY)/small_sim.log || true
	@RANDOM_START="$(call SIM_RANDOM_START,7,lse_noc_small)" \
	  $(DV_RUN) small sim 7 startup random_init | tee $(DV_SUMMARY)/small_random_start.log || true
	@$(DV_RUN) large verilator $(DV_SEED) random io_large | tee $(DV_SUMMARY)/large_verilator.log || true
	@$(DV_RUN) large sim $(DV_SEED) $(TOP_TESTS_LARGE) | tee $(DV_SUMMARY)/large_sim.log || true
	@bash dv/bin/log_summary.sh $(DV_SUMMARY)/*.log

# The large build's list in the simulator, which is too long for CI.
.PHONY: test-top-large

test-top-large:
	@mkdir -p $(DV_SUMMARY)
	@rm -f $(DV_SUMMARY)/large.log
	@$(DV_RUN) large sim $(DV_SEED) $(TOP_TESTS_LARGE) | tee $(DV_SUMMARY)/large.log || true
	@bash dv/bin/log_summary.sh $(DV_SUMMARY)/large.log

test-top-coverage: coverage

# Writes the CPU seconds of the last Verilator runs of the small build into
# the list that orders them, longest first.
test-top-times:
	@test -s $(DV_BUILD)/times_verilator_small.tsv
	@{ head -1 $(DV_BUILD)/times_verilator_small.tsv; \
	  tail -n +2 $(DV_BUILD)/times_verilator_small.tsv | sort -t "$$(printf '\t')" -k2,2nr -k1,1; } > $(DV_TIMES)
	@wc -l < $(DV_TIMES)

# Small-build tests in the simulator alone, named by mutant rows of the top
# level: the start, and the error groups of a slice and a cluster page.
TOP_UNIT_TESTS := startup err_single iso_stall

.PHONY: test-top-unit

test-top-unit:
	@mkdir -p $(DV_SUMMARY)
	@rm -f $(DV_SUMMARY)/unit.log
	@$(DV_RUN_SERIAL) small sim $(DV_SEED) $(TOP_UNIT_TESTS) | tee $(DV_SUMMARY)/unit.log || true
	@bash dv/bin/log_summary.sh $(DV_SUMMARY)/unit.log
