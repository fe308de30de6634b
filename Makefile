# Lessee-NoC build and test targets.

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD_DIR := build
TOPS := lse_noc_small lse_noc_large

include tools/flow.mk
include $(filter-out tools/flow.mk,$(wildcard tools/*.mk))

.PHONY: all lint lint-verilator lint-slang elab test model ci clean build-check mutants

all: lint test elab

# CONTINUOUS INTEGRATION
# Every step runs, several at a time, each into its own log; the closing line
# adds up the steps' own result lines, and a step that failed without one
# counts as a failure.
CI_JOBS ?= 4
CI_STEPS = lint elab $(UNIT_TESTS) test-formal-sva formal mutants

ci:
	@mkdir -p $(BUILD_DIR)/ci
	@rm -f $(BUILD_DIR)/ci/*.log
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(CI_JOBS) --output-sync=target \
	  $(addprefix ci-,$(CI_STEPS)) || status=1; \
	bash dv/bin/log_summary.sh $(BUILD_DIR)/ci/*.log || status=1; \
	exit $$status

ci-%:
	@echo "== $*"
	@rc=0; $(MAKE) --no-print-directory $* > $(BUILD_DIR)/ci/$*.log 2>&1 || rc=$$?; \
	tail -20 $(BUILD_DIR)/ci/$*.log; \
	if [ $$rc -ne 0 ]; then echo "$*: 0 passed, 1 failed" >> $(BUILD_DIR)/ci/$*.log; fi; \
	exit $$rc

# LINT
LINT_WAIVERS := rtl/lint/waivers.vlt $(wildcard rtl/*/*.vlt)

lint: lint-verilator lint-slang

lint-verilator:
	@for top in $(TOPS); do \
	  echo "lint $$top (verilator)"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/$$top.f --top-module $$top; \
	done
	@echo "lint-verilator: $(words $(TOPS)) passed, 0 failed"

lint-slang:
	@for top in $(TOPS); do \
	  echo "lint $$top (slang)"; \
	  slang -q --top $$top -f rtl/$$top.f; \
	done
	@echo "lint-slang: $(words $(TOPS)) passed, 0 failed"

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
include $(wildcard dv/*/tests.mk dv/*/*/tests.mk)
include dv/mutants/targets.mk
include formal/formal.mk formal/sva/tests.mk

test: $(UNIT_TESTS)

# MUTANTS
# Deliberate one-line faults from dv/mutants/mutants.tsv, each applied to a copy
# of the tree and run against its named test, which must fail.
build-check: lint-slang
	@verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/lse_noc_small.f --top-module lse_noc_small

mutants:
	python3 dv/mutants/mutate.py run --build $(BUILD_DIR)/mutants

# MODEL CHECKING (outside CI)
model:
	bash model/run.sh

clean:
	rm -rf $(BUILD_DIR)
