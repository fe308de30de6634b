# Formal proofs: every .sby in a folder of formal/ is one proof of CI.

BUILD_DIR ?= build
FORMAL_BUILD := $(BUILD_DIR)/formal
FORMAL_PROOFS := $(sort $(wildcard formal/*/*.sby))
FORMAL_RESULTS := $(foreach p,$(FORMAL_PROOFS),$(FORMAL_BUILD)/$(notdir $(p:.sby=)).result)
# Wall-clock limit of one proof. Two crosspoint proofs ran past 900 s while the
# machine was overloaded, so the limit leaves room for that.
FORMAL_TIMEOUT ?= 1800

.PHONY: formal formal-full formal-force

# $(call formal_table,RESULTS,LOG): the result lines under a heading, then the
# count. A proof passes only on a PASS from the prover. A counterexample, an
# induction step that fails, an error or a time-out counts as a failure.
define formal_table
  mkdir -p $(dir $(2)); \
  { printf '%-24s %-16s %-34s %7s  %s\n' proof engine depth time verdict; \
    cat $(1); \
    passed=$$(grep -c ' PASS$$' $(1) /dev/null | awk -F: '{ n += $$2 } END { print n }'); \
    total=$$(echo $(1) | wc -w); \
    echo "$$passed passed, $$((total - passed)) failed"; } | tee $(2); \
  ! grep -qv ' PASS$$' $(1)
endef

formal: $(FORMAL_RESULTS)
	@$(call formal_table,$(FORMAL_RESULTS),$(BUILD_DIR)/logs/formal.log)

$(FORMAL_BUILD)/%.result: formal-force
	@mkdir -p $(FORMAL_BUILD)
	@formal/prove.sh $(filter %/$*.sby,$(FORMAL_PROOFS)) $(FORMAL_BUILD)/$* $(FORMAL_TIMEOUT) > $@

formal-force:

# FULL DEPTHS
# Outside CI. A proof that CI runs bounded, or at a smaller depth, has its full
# form in formal/<folder>/full/ under the same name, and the folder's
# targets.mk gives it the target formal-<folder>-full with formal_full_results.
FORMAL_FULL_BUILD := $(FORMAL_BUILD)/full
FORMAL_FULL_PROOFS := $(sort $(wildcard formal/*/full/*.sby))
formal_full_results = $(foreach p,$(filter formal/$(1)/full/%,$(FORMAL_FULL_PROOFS)), \
  $(FORMAL_FULL_BUILD)/$(notdir $(p:.sby=)).result)

formal-full: $(foreach p,$(FORMAL_FULL_PROOFS),$(FORMAL_FULL_BUILD)/$(notdir $(p:.sby=)).result)
	@$(call formal_table,$^,$(BUILD_DIR)/logs/formal-full.log)

$(FORMAL_FULL_BUILD)/%.result: formal-force
	@mkdir -p $(FORMAL_FULL_BUILD)
	@formal/prove.sh $(filter %/$*.sby,$(FORMAL_FULL_PROOFS)) $(FORMAL_FULL_BUILD)/$* $(FORMAL_TIMEOUT) > $@

# LINT
FORMAL_LINT_TOPS := lse_fifo_formal:formal/common/lse_fifo_formal.sv \
	lse_credit_formal:formal/common/lse_credit_formal.sv \
	lse_arb_formal:formal/common/lse_arb_formal.sv \
	lse_xp_formal:formal/xp/lse_xp_formal.sv

.PHONY: lint-formal

lint-formal:
	@for entry in $(FORMAL_LINT_TOPS); do \
	  top=$${entry%%:*}; file=$${entry#*:}; \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall formal/lint.vlt -f rtl/common/common.f -f rtl/xp/xp.f $$file \
	    --top-module $$top || exit 1; \
	  slang -q --top $$top -f rtl/common/common.f -f rtl/xp/xp.f $$file || exit 1; \
	done
	@echo "lint lse_hn_slice_sva"
	@verilator --lint-only -Wall formal/lint.vlt formal/sva/lse_hn_slice_sva.vlt rtl/hn/lse_hn_waivers.vlt \
	  -f rtl/common/common.f -f rtl/hn/hn.f -f formal/sva/hn_sva.f --top-module lse_hn_slice
	@slang -q --top lse_hn_slice -f rtl/common/common.f -f rtl/hn/hn.f -f formal/sva/hn_sva.f
	@echo "lint tb_formal_sva"
	@verilator --lint-only -Wall --timing formal/lint.vlt -f formal/sva/tb_formal_sva.f \
	  --top-module tb_formal_sva
	@slang -q --top tb_formal_sva -f formal/sva/tb_formal_sva.f
