# Lessee-NoC build and test targets.

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD_DIR := build
TOPS := lse_noc_small lse_noc_large

include tools/flow.mk
include $(filter-out tools/flow.mk,$(wildcard tools/*.mk))

.PHONY: all lint lint-verilator lint-slang elab test model ci clean build-check mutants

all: lint test elab

ci: lint test elab

# LINT
LINT_WAIVERS := rtl/lint/waivers.vlt $(wildcard rtl/*/*.vlt)

lint: lint-verilator lint-slang

lint-verilator:
	@for top in $(TOPS); do \
	  echo "lint $$top (verilator)"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/$$top.f --top-module $$top; \
	done

lint-slang:
	@for top in $(TOPS); do \
	  echo "lint $$top (slang)"; \
	  slang -q --top $$top -f rtl/$$top.f; \
	done

# ELABORATION
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for top in $(TOPS); do \
	  echo "elab $$top"; \
	  $(ELAB) --top $$top $(ELAB_FLAGS) -f rtl/$$top.f > $(BUILD_DIR)/elab/$$top.log 2>&1 \
	    || { tail -40 $(BUILD_DIR)/elab/$$top.log; exit 1; }; \
	done

# TESTS
UNIT_TESTS :=
include $(wildcard dv/*/tests.mk dv/*/*/tests.mk)

test: $(UNIT_TESTS)

# MUTANTS
# Deliberate one-line faults from dv/mutants/mutants.tsv, each applied to a copy
# of the tree and run against its named test, which must fail.
build-check: lint-slang

mutants:
	python3 dv/mutants/mutate.py run --build $(BUILD_DIR)/mutants

# MODEL CHECKING (outside CI)
model:
	bash model/run.sh

clean:
	rm -rf $(BUILD_DIR)
