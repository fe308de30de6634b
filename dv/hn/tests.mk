HNV_BUILD := $(BUILD_DIR)/hnv
HNV_LOGS := $(HNV_BUILD)/logs
HNV_SEED ?= 1
HNV_VERILATOR := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user -j $(VERILATOR_JOBS)

# tests that must pass, run in CI in the simulator
HNV_PASS := core random_core smoke writeback_race one_line_per_slot busy_victim \
  victim_after_cam unique_after_invalidate throughput hit_latency \
  registers reset_traffic partial_writes maintenance model_unique_grant \
  model_writeback_snoop model_backinv_unique model_isolated_owner model_isolated_forward \
  model_isolated_grants array_errors error_table scrub_patrol isolation_purge ce_victim \
  model_read_after_eviction isolated_victim isolated_partial tag_dirty_flip purge_busy_set \
  vector_rebuild broadcast_clean_unique error_syndromes filter_injector_words error_sources \
  once_keep_dirty

# random mixes, retries, one set, memory errors and the model cases
HNV_PASS += random random_backpressure retry collide filter_evict memory_errors \
  model_unique_hit model_fwd_after_others model_clean_unique_lost model_grant_before_retry \
  model_backinv_fill model_busy_victim

# small-build tests outside CI; the large build runs the random test
HNV_MORE :=

# far atomics, the exclusive monitor, stash and way partitions
HNV_ATOMIC := atomic_ops atomic_bounds atomic_refused atomic_holders atomic_poison \
  atomic_parallel atomic_same_line atomic_read_order atomic_victim atomic_zero_partition \
  atomic_retry excl_pairs excl_race stash_targets partition_registers partition_fills
HNV_PASS += $(HNV_ATOMIC)

# serialization against victim releases
HNV_CAM := victim_release_alloc
HNV_PASS += $(HNV_CAM)
HNV_PASS += broadcast_atomic atomic_cancel
HNV_PASS += purge_hold_drain purge_hold_limit victim_last_entry rebuild_isolated_poison \
  rebuild_after_purge rebuild_after_poison purge_waits_broadcast broadcast_isolated_poison
HNV_PASS += broadcast_isolated_read_clean broadcast_isolated_read_not_shared_dirty \
  broadcast_isolated_read_unique broadcast_isolated_read_once broadcast_isolated_clean_shared \
  broadcast_isolated_clean_invalid broadcast_isolated_atomic_load broadcast_isolated_atomic_swap \
  broadcast_isolated_atomic_compare broadcast_isolated_atomic_store \
  broadcast_isolated_write_partial broadcast_isolated_write_full
HNV_PASS += lost_way_isolated_owner lost_way_owner_isolated_first
HNV_PASS += stash_writeback copyback_lost_way

# admission by class and the class of a PCrdReturn
HNV_RETRY := retry_return_class retry_class_min
HNV_PASS += $(HNV_RETRY)
HNV_ALL := $(HNV_PASS) $(HNV_MORE)

# rebuilds against a victim reservation and the purge end, on a slice of one
# filter way, where the filter injector's vector words are way 0's
HNV_REVIEW := reserved_victim_pending purge_passed_pending purge_passed_broadcast
HNV_REVIEW_PARAMS := -G Sets=4 -G Ways=1 -G VbEntries=2 -G AtomOperands=1
HNV_LARGE := random

# Reduced slices, as a proof harness builds them: four sets in both arrays,
# two ways or one, two victim buffer entries and one atomic operand entry.
# Not in CI or the matrix. The runs take about two minutes in all.
HNV_REDUCED := smoke core random_core random
HNV_REDUCED_WAYS := 2 1

UNIT_TESTS += test-hn
MATRIX_TESTS += test-hn-all test-hn-bench

.PHONY: test-hn test-hn-all test-hn-bench test-hn-atomic-slice test-hn-cam test-hn-reduced \
  test-hn-retry

# $(call hnv_sim,FILELIST,TEST,LOG,PARAMS): one run in the simulator; a non-zero
# exit adds a failed count, so a crash or a fired assertion is never a pass
define hnv_sim
  status=0; $(call sim_run,-f $(1) $(4),tb_hn,$(HNV_SEED)) +test=$(2) +seed=$(HNV_SEED) \
    > $(3) 2>&1 || status=$$?; \
  grep -E '^(RESULT|FAIL|[0-9]+ passed)' $(3) || true; \
  [ $$status = 0 ] || echo "0 passed, 1 failed (exit status $$status)" | tee -a $(3)
endef

# $(call hnv_vl_build,FILELIST,DIR,PARAMS)
define hnv_vl_build
  rm -f $(2)/vtb; $(HNV_VERILATOR) $(3) -f $(1) --top-module tb_hn -Mdir $(2) -o vtb > $(2).build.log 2>&1 \
    || { tail -20 $(2).build.log; echo "Verilator build failed: $(2)"; }
endef

# $(call hnv_vl_run,DIR,TEST,LOG)
define hnv_vl_run
  status=0; $(1)/vtb +test=$(2) +seed=$(HNV_SEED) \
    +verilator+coverage+file+$(COVERAGE_DATA)/hn_$(2)_$(notdir $(1)).dat > $(3) 2>&1 \
    || status=$$?; \
  grep -E '^(RESULT|FAIL|[0-9]+ passed)' $(3) || true; \
  [ $$status = 0 ] || echo "0 passed, 1 failed (exit status $$status)" | tee -a $(3)
endef

# STOP_ON_FAIL ends a suite at its first failing test, as a mutant run needs.
define hnv_sim_suite
  @mkdir -p $(HNV_BUILD) $(HNV_LOGS)
  @rm -f $(HNV_LOGS)/hn_*.log
  @for test in $(1); do \
    echo "home slice $$test, simulator"; \
    $(call hnv_sim,dv/hn/slice.f,$$test,$(HNV_LOGS)/hn_$${test}_sim.log,); \
    if [ -n "$(STOP_ON_FAIL)" ] && [ $$status != 0 ]; then break; fi; \
  done
endef

define hnv_suite
  $(call hnv_sim_suite,$(1))
  @mkdir -p $(COVERAGE_DATA)
  @$(call hnv_vl_build,dv/hn/slice.f,$(HNV_BUILD)/vl_small,)
  @for test in $(1); do \
    echo "home slice $$test, Verilator"; \
    $(call hnv_vl_run,$(HNV_BUILD)/vl_small,$$test,$(HNV_LOGS)/hn_$${test}_vl.log); \
  done
endef

define hnv_review_suite
  @for test in $(HNV_REVIEW); do \
    echo "home slice $$test, 4 sets of 1 way, simulator"; \
    $(call hnv_sim,dv/hn/slice.f,$$test,$(HNV_LOGS)/hn_$${test}_reduced_sim.log,$(HNV_REVIEW_PARAMS)); \
  done
endef

test-hn:
	$(call hnv_sim_suite,$(HNV_PASS))
	$(call hnv_review_suite)
	@bash dv/bin/log_summary.sh $(HNV_LOGS)/hn_*.log

# the atomic, exclusive, stash and partition tests alone, for the mutants
test-hn-atomic-slice:
	$(call hnv_sim_suite,$(HNV_ATOMIC))
	@bash dv/bin/log_summary.sh $(HNV_LOGS)/hn_*.log

# the serialization tests alone, for the mutants
test-hn-cam:
	$(call hnv_sim_suite,$(HNV_CAM))
	@bash dv/bin/log_summary.sh $(HNV_LOGS)/hn_*.log

# the admission and PCrdReturn tests alone
test-hn-retry:
	$(call hnv_sim_suite,$(HNV_RETRY))
	@bash dv/bin/log_summary.sh $(HNV_LOGS)/hn_*.log

test-hn-all:
	$(call hnv_suite,$(HNV_ALL))
	$(call hnv_review_suite)
	@$(call hnv_vl_build,dv/hn/slice.f,$(HNV_BUILD)/vl_large,-GLarge=1)
	@for test in $(HNV_LARGE); do \
	  echo "home slice $$test, large build, simulator"; \
	  $(call hnv_sim,dv/hn/slice.f,$$test,$(HNV_LOGS)/hn_$${test}_large_sim.log,-G Large=1); \
	  echo "home slice $$test, large build, Verilator"; \
	  $(call hnv_vl_run,$(HNV_BUILD)/vl_large,$$test,$(HNV_LOGS)/hn_$${test}_large_vl.log); \
	done
	@bash dv/bin/log_summary.sh $(HNV_LOGS)/hn_*.log

test-hn-reduced:
	@mkdir -p $(HNV_BUILD) $(HNV_LOGS)
	@rm -f $(HNV_LOGS)/hnr_*.log
	@for ways in $(HNV_REDUCED_WAYS); do \
	  for test in $(HNV_REDUCED); do \
	    echo "home slice $$test, 4 sets of $$ways ways, simulator"; \
	    $(call hnv_sim,dv/hn/slice.f,$$test,$(HNV_LOGS)/hnr_$${ways}_$${test}_sim.log,-G Sets=4 -G Ways=$$ways -G VbEntries=2 -G AtomOperands=1); \
	  done; \
	done
	@bash dv/bin/log_summary.sh $(HNV_LOGS)/hnr_*.log

# The testbench against its own serial home: the tests must pass, and the same
# home with an early unique grant must be caught.
test-hn-bench:
	@mkdir -p $(HNV_BUILD) $(HNV_LOGS)
	@rm -f $(HNV_LOGS)/hnbench_*.log
	@for test in smoke random unique_after_invalidate; do \
	  echo "bench self-check $$test, simulator"; \
	  $(call hnv_sim,dv/hn/stub.f,$$test,$(HNV_LOGS)/hnbench_$${test}_sim.log,); \
	done
	@$(call hnv_vl_build,dv/hn/stub.f,$(HNV_BUILD)/vl_stub,)
	@for test in smoke random; do \
	  echo "bench self-check $$test, Verilator"; \
	  $(call hnv_vl_run,$(HNV_BUILD)/vl_stub,$$test,$(HNV_LOGS)/hnbench_$${test}_vl.log); \
	done
	@echo "bench self-check: early unique grant must fail"
	@if $(call sim_run,-f dv/hn/stub.f,tb_hn,$(HNV_SEED)) +test=unique_after_invalidate \
	    +seed=$(HNV_SEED) +stub_fault=early_unique > $(HNV_LOGS)/hnbench_fault.log 2>&1; then \
	  echo "0 passed, 1 failed (fault not caught)" | tee -a $(HNV_LOGS)/hnbench_fault_verdict.log; \
	else \
	  grep -m1 FAIL $(HNV_LOGS)/hnbench_fault.log; \
	  echo "1 passed, 0 failed (fault caught)" | tee $(HNV_LOGS)/hnbench_fault_verdict.log; \
	fi
	@bash dv/bin/log_summary.sh $(HNV_LOGS)/hnbench_*_sim.log $(HNV_LOGS)/hnbench_*_vl.log \
	  $(HNV_LOGS)/hnbench_fault_verdict.log
