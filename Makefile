# Lessee-NoC build and test targets.

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD_DIR := build
TOPS := lse_noc_small lse_noc_large

# Threads of each Verilator build; CI runs several builds at once.
VERILATOR_JOBS ?= 2
export VERILATOR_JOBS

# Every Verilator test run writes its coverage here, one file per run.
COVERAGE_DATA = $(BUILD_DIR)/coverage/data

include tools/flow.mk
include $(filter-out tools/flow.mk,$(wildcard tools/*.mk))

.PHONY: all lint lint-verilator lint-slang elab test test-all coverage model ci clean build-check mutants

all: lint test elab

# CONTINUOUS INTEGRATION
# Every step runs into its own log and never stops the others, and the longest
# steps start first. A step that fails without a failure in its own closing
# "N passed, N failed" line gets one added, and log_summary.sh counts a log
# without that line, or a missing log, as a failure.
CI_JOBS ?= $(shell nproc)
CI_LOGS := $(BUILD_DIR)/ci
CI_FIRST_STEPS := mutants test-top formal elab lint test-hn
CI_STEPS = $(CI_FIRST_STEPS) $(filter-out $(CI_FIRST_STEPS),$(UNIT_TESTS)) test-formal-sva \
  coverage

# Under make -n the steps are listed and not run, so there is nothing to sum
# up, and the folder is made on the line that make runs even then.
DRY_RUN = $(findstring n,$(firstword -$(MAKEFLAGS)))

ci:
	@rm -rf $(CI_LOGS)/*.log $(CI_LOGS)/*.time $(COVERAGE_DATA)
	@mkdir -p $(CI_LOGS); \
	$(if $(DRY_RUN),$(MAKE) --no-print-directory $(addprefix ci-,$(CI_STEPS)); exit;) \
	status=0; \
	TIMEFORMAT="%0R s wall, %0U s user, %0S s system"; \
	{ time { $(MAKE) --no-print-directory -j $(CI_JOBS) --output-sync=target \
	  $(addprefix ci-,$(CI_STEPS)) || status=1; }; } 2> $(CI_LOGS)/all.time; \
	echo "== CPU and wall time of each step"; \
	for step in $(CI_STEPS); do printf '%-18s %s\n' $$step "$$(cat $(CI_LOGS)/$$step.time 2>/dev/null)"; done; \
	echo "== all steps, $(CI_JOBS) jobs: $$(cat $(CI_LOGS)/all.time)," \
	  "$$(awk '{ printf "%.1f", ($$4 + $$7) / 60 }' $(CI_LOGS)/all.time) CPU minutes"; \
	bash dv/bin/log_summary.sh $(foreach step,$(CI_STEPS),$(CI_LOGS)/$(step).log) || status=1; \
	exit $$status

# Coverage reads what the Verilator runs of the other steps wrote.
ci-coverage: $(addprefix ci-,$(filter-out coverage,$(CI_STEPS)))

ci-%:
	@$(call run_step,$*,$(CI_LOGS))

# $(call run_step,TARGET,LOG_DIR)
define run_step
  rc=0; started=$$(date +%T); \
  TIMEFORMAT="%0R s wall, %0U s user, %0S s system"; \
  { time { $(MAKE) --no-print-directory $(1) > $(2)/$(1).log 2>&1 || rc=$$?; }; } 2> $(2)/$(1).time; \
  echo "== $(1)"; \
  tail -20 $(2)/$(1).log; \
  last=$$(grep -E '^([A-Za-z_-]+: )?[0-9]+ passed, [0-9]+ failed' $(2)/$(1).log | tail -1 || true); \
  case "$$rc:$$last" in 0:*) ;; *" 0 failed"*|*:) \
    echo "$(1): 0 passed, 1 failed (exit status $$rc)" >> $(2)/$(1).log ;; esac; \
  echo "== $(1) started $$started, exit status $$rc, $$(cat $(2)/$(1).time)"
endef

# FULL MATRIX
# Both simulators on every unit and top-level test, failing tests included,
# the large build in both, and the property bench in Verilator. Every target
# runs on after a failure, and the summary fails at the end.
ALL_LOGS := $(BUILD_DIR)/all
ALL_TESTS = $(MATRIX_TESTS) $(filter-out $(MATRIX_TESTS:-all=),$(UNIT_TESTS))

test-all:
	@mkdir -p $(ALL_LOGS)
	@rm -f $(ALL_LOGS)/*.log
	@status=0; \
	$(MAKE) --no-print-directory -j $(CI_JOBS) --output-sync=target \
	  $(addprefix all-,$(ALL_TESTS)) || status=1; \
	bash dv/bin/log_summary.sh $(foreach test,$(ALL_TESTS),$(ALL_LOGS)/$(test).log) || status=1; \
	exit $$status

all-%:
	@$(call run_step,$*,$(ALL_LOGS))

# COVERAGE
# Line and branch figures of the RTL alone and the test plan's cover points,
# from every Verilator coverage file in COVERAGE_DATA.
COVERAGE_BUILD := $(BUILD_DIR)/coverage

coverage:
	@mkdir -p $(COVERAGE_BUILD)
	@files=$$(ls $(COVERAGE_DATA)/*.dat 2>/dev/null || true); \
	[ -n "$$files" ] || { echo "no coverage data in $(COVERAGE_DATA)"; echo "coverage: 0 passed, 1 failed"; exit 1; }; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $$files; \
	verilator_coverage --annotate $(COVERAGE_BUILD)/annotated $(COVERAGE_BUILD)/merged.dat > /dev/null; \
	python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.tsv \
	  --unhit $(COVERAGE_BUILD)/unhit.txt $$files

# LINT
LINT_WAIVERS := rtl/lint/waivers.vlt $(filter-out rtl/lint/waivers.vlt,$(wildcard rtl/*/*.vlt))

# Verilator lints after its whole pipeline. The dataflow optimizer took about
# a quarter of that time and reports nothing, so it is off. A loop between bits
# of one signal that it would have taken apart is then reported as UNOPTFLAT.
LINT_VERILATOR := verilator --lint-only -Wall -fno-dfg

LINT_VERILATOR_TOPS := $(TOPS)
LINT_SLANG_TOPS := $(TOPS)

lint: lint-verilator lint-slang

# One target per top and linter, so that under make -j the large build's lint,
# the longest, does not wait for the small one.
lint-verilator: $(addprefix lint-verilator-,$(LINT_VERILATOR_TOPS))
	@echo "lint-verilator: $(words $(LINT_VERILATOR_TOPS)) passed, 0 failed"

lint-verilator-%:
	@echo "lint $* (verilator)"
	@$(LINT_VERILATOR) $(LINT_WAIVERS) -f rtl/$*.f --top-module $*

lint-slang: $(addprefix lint-slang-,$(LINT_SLANG_TOPS))
	@echo "lint-slang: $(words $(LINT_SLANG_TOPS)) passed, 0 failed"

lint-slang-%:
	@echo "lint $* (slang)"
	@slang -q --top $* -f rtl/$*.f

# ELABORATION
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for top in $(TOPS); do \
	  echo "elab $$top"; \
	  $(ELAB) --top $$top $(ELAB_FLAGS) -f rtl/$$top.f > $(BUILD_DIR)/elab/$$top.log 2>&1 \
	    || { tail -40 $(BUILD_DIR)/elab/$$top.log; exit 1; }; \
	done
	@echo "elab: $(words $(TOPS)) passed, 0 failed"

# TESTS
UNIT_TESTS :=
MATRIX_TESTS :=
include $(wildcard dv/*/tests.mk dv/*/*/tests.mk)
include dv/mutants/targets.mk
include formal/formal.mk formal/sva/tests.mk $(wildcard formal/*/targets.mk)

test: $(UNIT_TESTS)

# MUTANTS
# Deliberate one-line faults from dv/mutants/mutants.tsv, each applied to a copy
# of the tree and run against its named test, which must fail.
# A mutant's run names its own file list (BUILD_CHECK_FILES) and waivers of
# the unit stubs in it (BUILD_CHECK_WAIVERS), see dv/mutants/README.rst.
BUILD_CHECK_FILES ?= rtl/lse_noc_small.f
BUILD_CHECK_WAIVERS ?=

build-check:
	@slang -q --top lse_noc_small -f $(BUILD_CHECK_FILES)
	@$(LINT_VERILATOR) $(LINT_WAIVERS) $(BUILD_CHECK_WAIVERS) -f $(BUILD_CHECK_FILES) \
	  --top-module lse_noc_small

MUTANT_JOBS ?= $(CI_JOBS)

mutants:
	python3 dv/mutants/mutate.py run --build $(BUILD_DIR)/mutants --jobs $(MUTANT_JOBS)

# MODEL CHECKING (outside CI)
model:
	bash model/run.sh

clean:
	rm -rf $(BUILD_DIR)
