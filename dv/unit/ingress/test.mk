# Ingress unit test

INGRESS_FILES := dv/unit/ingress/files.f
INGRESS_SEED := 1

TESTS += test-ingress test-ingress-verilator

.PHONY: test-ingress test-ingress-verilator

test-ingress:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(INGRESS_SEED)"
	$(SIM_RUN) -f $(INGRESS_FILES) --top tb_ingress --seed $(INGRESS_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-ingress-verilator:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator build, seed $(INGRESS_SEED), random start state"
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Mdir $(BUILD)/$@ -o tb -f $(INGRESS_FILES) --top-module tb_ingress > $(BUILD)/$@/build.log 2>&1 || { tail -n 40 $(BUILD)/$@/build.log; exit 1; }
	$(BUILD)/$@/tb +verilator+seed+$(INGRESS_SEED) +verilator+rand+reset+2 2>&1 | tee $(BUILD)/$@/sim.log
