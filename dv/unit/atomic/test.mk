# Atomic unit tests: the ALU and the exclusive monitor

ATOMIC_FILES := dv/unit/atomic/files.f
ATOMIC_RTL := rtl/ehn_atomic.f
ATOMIC_SEED := 1
ATOMIC_MODULES := ehn_atomic ehn_atomic_mon ehn_atomic_alu

TESTS += test-atomic test-atomic-random-start test-atomic-mon test-atomic-mon-random-start

.PHONY: test-atomic test-atomic-random-start test-atomic-mon test-atomic-mon-random-start
.PHONY: lint-atomic elab-atomic formal-atomic

test-atomic:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(ATOMIC_SEED)"
	$(SIM_RUN) -f $(ATOMIC_FILES) --top tb_atomic --seed $(ATOMIC_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-atomic-mon:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(ATOMIC_SEED)"
	$(SIM_RUN) -f $(ATOMIC_FILES) --top tb_atomic_mon --seed $(ATOMIC_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

# Start the unit, and the proof's copy of the monitor, from random register values
test-atomic-random-start:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(ATOMIC_SEED), random start state"
	$(SIM_RUN) -f $(ATOMIC_FILES) --top tb_atomic --seed $(ATOMIC_SEED) \
	  $(call SIM_RANDOM_START,$(ATOMIC_SEED),$(ATOMIC_MODULES)) 2>&1 | tee $(BUILD)/$@/sim.log

test-atomic-mon-random-start:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(ATOMIC_SEED), random start state"
	$(SIM_RUN) -f $(ATOMIC_FILES) --top tb_atomic_mon --seed $(ATOMIC_SEED) \
	  $(call SIM_RANDOM_START,$(ATOMIC_SEED),$(ATOMIC_MODULES) ehn_atomic_mon_fv) 2>&1 | tee $(BUILD)/$@/sim.log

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
