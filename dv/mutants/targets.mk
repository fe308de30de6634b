# Simulator-only runs of the unit testbenches, named by mutant rows so that a
# mutant costs one short run instead of a unit's whole suite.

.PHONY: test-common-unit test-mem-unit test-cp-unit

test-common-unit: $(foreach t,$(COMMON_TESTS),$(COMMON_BUILD)/$(t).sim.result)
	@dv/bin/summary.sh $^

test-cp-unit: $(foreach s,$(CP_SEEDS),$(CP_BUILD)/seed$(s).sim.result)
	@dv/bin/summary.sh $^

test-mem-unit:
	@mkdir -p $(MEM_BUILD)/unit
	@rm -f $(MEM_BUILD)/unit/*.log
	@$(call mem_run,$(SIM) $(SIM_FLAGS) -f dv/mem/tb_mem_port.f --top tb --seed 1 +seed=1,$(MEM_BUILD)/unit/mem_port.log)
	@$(call mem_run,$(SIM) $(SIM_FLAGS) -f dv/mem/tb_hn_sam.f --top tb_hn_sam --seed 1 +seed=1,$(MEM_BUILD)/unit/hn_sam.log)
	@bash dv/bin/log_summary.sh $(MEM_BUILD)/unit/*.log
