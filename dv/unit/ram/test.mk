# RAM wrapper tests

RAM_FILES := dv/unit/ram/files.f

TESTS += test-ram

.PHONY: test-ram

test-ram:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SEED)"
	$(SIM_RUN) -f $(RAM_FILES) --top tb --seed $(SEED) 2>&1 | tee $(BUILD)/$@/sim.log
