# Memory interface unit test

MEMIF_FILES := dv/unit/memif/files.f
MEMIF_SEED := 1

TESTS += test-memif test-memif-verilator

.PHONY: test-memif test-memif-verilator

test-memif:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(MEMIF_SEED)"
	$(SIM_RUN) -f $(MEMIF_FILES) --top tb_memif --seed $(MEMIF_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-memif-verilator:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator build, seed $(MEMIF_SEED)"
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Mdir $(BUILD)/$@ -o tb -f $(MEMIF_FILES) --top-module tb_memif > $(BUILD)/$@/build.log
	$(BUILD)/$@/tb +verilator+seed+$(MEMIF_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
