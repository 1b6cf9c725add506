# Atomic unit tests: the ALU and the exclusive monitor

ATOMIC_FILES := dv/unit/atomic/files.f
ATOMIC_RTL := rtl/ehn_atomic.f
ATOMIC_SEED := 1

TESTS += test-atomic test-atomic-verilator test-atomic-mon test-atomic-mon-verilator

.PHONY: test-atomic test-atomic-verilator test-atomic-mon test-atomic-mon-verilator
.PHONY: lint-atomic elab-atomic formal-atomic

test-atomic:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(ATOMIC_SEED)"
	$(SIM_RUN) -f $(ATOMIC_FILES) --top tb_atomic --seed $(ATOMIC_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-atomic-mon:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(ATOMIC_SEED)"
	$(SIM_RUN) -f $(ATOMIC_FILES) --top tb_atomic_mon --seed $(ATOMIC_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

# Start every register from a random value in the Verilator runs
test-atomic-verilator test-atomic-mon-verilator: test-%-verilator:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator build, seed $(ATOMIC_SEED), random start state"
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Mdir $(BUILD)/$@ -o tb -f $(ATOMIC_FILES) --top-module tb_$(subst -,_,$*) > $(BUILD)/$@/build.log 2>&1 || { tail -n 40 $(BUILD)/$@/build.log; exit 1; }
	$(BUILD)/$@/tb +verilator+seed+$(ATOMIC_SEED) +verilator+rand+reset+2 2>&1 | tee $(BUILD)/$@/sim.log

# Lint and synthesis lint of the unit alone, as it is not yet in the top level
lint: lint-atomic
elab: elab-atomic

lint-atomic:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator and slang on ehn_atomic"
	$(VERILATOR) --lint-only -Wall -Mdir $(BUILD)/$@ $(LINT_WAIVERS) -f $(ATOMIC_RTL) --top-module ehn_atomic
	$(SLANG) --quiet -Werror -f $(ATOMIC_RTL) --top ehn_atomic

elab-atomic:
	@mkdir -p $(BUILD)/$@
	@echo "$@: synthesis lint of ehn_atomic"
	$(SYNTH_LINT) --top ehn_atomic -f $(ATOMIC_RTL) 2>&1 | tee $(BUILD)/$@/lint.log

# Bounded check of the monitor against its rules: 4 slots to depth 10 and
# 64 slots to depth 8, on two lines
formal: formal-atomic

formal-atomic:
	@mkdir -p $(BUILD)/$@
	@echo "$@: dv/unit/atomic/monitor.sby"
	cd dv/unit/atomic && timeout 900 $(SBY) -f -j 1 --prefix $(abspath $(BUILD))/$@/monitor monitor.sby \
	  > $(abspath $(BUILD))/$@/monitor.log 2>&1 || { tail -n 30 $(abspath $(BUILD))/$@/monitor.log; exit 1; }
	@grep -a -h "DONE\|summary: Elapsed clock" $(BUILD)/$@/monitor.log | sed 's/^SBY [0-9:]* //'

# Atomic compute in the data buffer, against the ALU's reference model
ATOMIC_DB_FILES := dv/unit/atomic/files_databuf.f

TESTS += test-atomic-databuf

.PHONY: test-atomic-databuf

test-atomic-databuf:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(ATOMIC_SEED)"
	$(SIM_RUN) -f $(ATOMIC_DB_FILES) --top tb_atomic_databuf --seed $(ATOMIC_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
