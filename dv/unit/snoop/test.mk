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
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Mdir $(BUILD)/$@ -o tb -f $(SNOOP_FILES) --top-module tb_snoop > $(BUILD)/$@/build.log
	$(BUILD)/$@/tb +verilator+seed+$(SNOOP_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

# The same testbench with partial data from UDP owners accepted
TESTS += test-snoop-udp

.PHONY: test-snoop-udp

test-snoop-udp:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SNOOP_SEED), UDP owners"
	$(SIM_RUN) -f $(SNOOP_FILES) --top tb_snoop -G UDP=1 --seed $(SNOOP_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

# Victim buffer with the snoop engine: watchdog expiry and absorbing records
VB_FILES := dv/unit/snoop/files_vb.f

TESTS += test-vb test-vb-verilator

.PHONY: test-vb test-vb-verilator

test-vb:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SNOOP_SEED)"
	$(SIM_RUN) -f $(VB_FILES) --top tb_vb --seed $(SNOOP_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-vb-verilator:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator build, seed $(SNOOP_SEED)"
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Mdir $(BUILD)/$@ -o tb -f $(VB_FILES) --top-module tb_vb > $(BUILD)/$@/build.log
	$(BUILD)/$@/tb +verilator+seed+$(SNOOP_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
