# Deeper proofs of the memory port, outside CI's formal run. Each runs as
# the proofs of formal.mk do and gets one result line.

FORMAL_MEM_FULL_PROOFS := $(sort $(wildcard formal/mem/full/*.sby))
FORMAL_MEM_FULL_BUILD := $(BUILD_DIR)/formal/mem-full
FORMAL_MEM_FULL_RESULTS := $(foreach p,$(FORMAL_MEM_FULL_PROOFS),$(FORMAL_MEM_FULL_BUILD)/$(notdir $(p:.sby=)).result)
FORMAL_MEM_FULL_TIMEOUT ?= 7200

.PHONY: formal-mem-full

formal-mem-full: $(FORMAL_MEM_FULL_RESULTS)
	$(if $(FORMAL_MEM_FULL_RESULTS),,$(error no proof found in formal/mem/full))
	@{ printf '%-24s %-16s %-26s %7s  %s\n' proof engine depth time verdict; \
	  cat $^; \
	  passed=$$(grep -c ' PASS$$' $^ /dev/null | awk -F: '{ n += $$2 } END { print n }'); \
	  echo "$$passed passed, $$(($(words $^) - passed)) failed"; }
	@! grep -qv ' PASS$$' $^

$(FORMAL_MEM_FULL_BUILD)/%.result: formal-force
	@mkdir -p $(FORMAL_MEM_FULL_BUILD)
	@formal/prove.sh $(filter %/$*.sby,$(FORMAL_MEM_FULL_PROOFS)) $(FORMAL_MEM_FULL_BUILD)/$* $(FORMAL_MEM_FULL_TIMEOUT) > $@
