# Crosspoint proofs at full depth: the contents proofs unbounded, and the DAT
# contents bounded to depth 6, where CI runs them bounded to depths 6 and 4.
.PHONY: formal-xp-full

formal-xp-full: $(call formal_full_results,xp)
	@$(call formal_table,$^,$(BUILD_DIR)/logs/formal-xp-full.log)
