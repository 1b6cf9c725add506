# Tracker unit tests

TRACKER_FILES := dv/unit/tracker/files.f
TRACKER_ARB_FILES := dv/unit/tracker/arb_files.f
TRACKER_ABSORB_FILES := dv/unit/tracker/absorb_files.f
TRACKER_SEED := 1

TESTS += test-tracker test-tracker-arb test-tracker-absorb

.PHONY: test-tracker test-tracker-arb test-tracker-absorb

test-tracker:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(TRACKER_SEED)"
	$(SIM_RUN) -f $(TRACKER_FILES) --top tb_tracker --seed $(TRACKER_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-tracker-arb:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(TRACKER_SEED)"
	$(SIM_RUN) -f $(TRACKER_ARB_FILES) --top tb_tracker_arb --seed $(TRACKER_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-tracker-absorb:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(TRACKER_SEED)"
	$(SIM_RUN) -f $(TRACKER_ABSORB_FILES) --top tb_tracker_absorb --seed $(TRACKER_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
