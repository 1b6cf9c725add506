# SLC unit test

SLC_FILES := dv/unit/slc/files.f
SLC_DB_FILES := dv/unit/slc/files_databuf.f
SLC_SEED := 1

TESTS += test-slc test-slc-verilator test-slc-databuf

.PHONY: test-slc test-slc-verilator test-slc-databuf

test-slc:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SLC_SEED)"
	$(SIM_RUN) -f $(SLC_FILES) --top tb_slc --seed $(SLC_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-slc-verilator:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator build, seed $(SLC_SEED)"
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Mdir $(BUILD)/$@ -o tb -f $(SLC_FILES) --top-module tb_slc > $(BUILD)/$@/build.log
	$(BUILD)/$@/tb +verilator+seed+$(SLC_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-slc-databuf:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SLC_SEED)"
	$(SIM_RUN) -f $(SLC_DB_FILES) --top tb_slc_databuf --seed $(SLC_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
