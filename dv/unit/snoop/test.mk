# Snoop engine unit test

SNOOP_FILES := dv/unit/snoop/files.f
SNOOP_SEED := 1

TESTS += test-snoop test-snoop-verilator

.PHONY: test-snoop test-snoop-verilator

test-snoop:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SNOOP_SEED)"
	$(SIM_RUN) -f $(SNOOP_FILES) --top tb_snoop --seed $(SNOOP_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-snoop-verilator:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator build, seed $(SNOOP_SEED)"
	$(VERILATOR) --binary --timing --assert -Mdir $(BUILD)/$@ -o tb -f $(SNOOP_FILES) --top-module tb_snoop > $(BUILD)/$@/build.log
	$(BUILD)/$@/tb +verilator+seed+$(SNOOP_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
