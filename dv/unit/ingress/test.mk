# Ingress unit tests

INGRESS_FILES := dv/unit/ingress/files.f
INGRESS_OWED_FILES := dv/unit/ingress/files_owed.f
INGRESS_SEED := 1

TESTS += test-ingress test-ingress-random-start test-ingress-owed

.PHONY: test-ingress test-ingress-random-start test-ingress-owed

test-ingress:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(INGRESS_SEED)"
	$(SIM_RUN) -f $(INGRESS_FILES) --top tb_ingress --seed $(INGRESS_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-ingress-random-start:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(INGRESS_SEED), random start state"
	$(SIM_RUN) -f $(INGRESS_FILES) --top tb_ingress --seed $(INGRESS_SEED) \
	  $(call SIM_RANDOM_START,$(INGRESS_SEED),ehn_ingress ehn_ingress_decode ehn_ingress_owed ehn_ingress_dvm) 2>&1 | tee $(BUILD)/$@/sim.log

test-ingress-owed:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, directed budgets and refills"
	$(SIM_RUN) -f $(INGRESS_OWED_FILES) --top tb_ingress_owed --seed $(INGRESS_SEED) 2>&1 | tee $(BUILD)/$@/sim.log
