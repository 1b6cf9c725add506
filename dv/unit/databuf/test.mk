# Data-buffer unit test

DATABUF_FILES := dv/unit/databuf/files.f
DATABUF_SEED := 1

TESTS += test-databuf

.PHONY: test-databuf

test-databuf:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(DATABUF_SEED)"
	$(SIM_RUN) -f $(DATABUF_FILES) --top tb_databuf --seed $(DATABUF_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
