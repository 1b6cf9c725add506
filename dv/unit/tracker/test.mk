# Tracker unit test

TRACKER_FILES := dv/unit/tracker/files.f
TRACKER_SEED := 1

TESTS += test-tracker

.PHONY: test-tracker

test-tracker:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(TRACKER_SEED)"
	$(SIM_RUN) -f $(TRACKER_FILES) --top tb_tracker --seed $(TRACKER_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
