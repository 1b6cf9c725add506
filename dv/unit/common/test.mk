# Shared-module tests

COMMON_FILES := dv/unit/common/files.f

TESTS += test-common test-common-random-start

.PHONY: test-common test-common-random-start

test-common:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SEED)"
	$(SIM_RUN) -f $(COMMON_FILES) --top tb --seed $(SEED) 2>&1 | tee $(BUILD)/$@/sim.log

# Start every shared module from random register values
COMMON_MODULES := ehn_fifo ehn_rr_arb ehn_err_merge ehn_secded_enc ehn_secded_dec

test-common-random-start:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SEED), random start state"
	$(SIM_RUN) -f $(COMMON_FILES) --top tb --seed $(SEED) $(call SIM_RANDOM_START,$(SEED),$(COMMON_MODULES)) 2>&1 | \
	  tee $(BUILD)/$@/sim.log

# Register block: refused mode writes, clear commands and bounded reads
CSR_FILES := dv/unit/common/files_csr.f

TESTS += test-csr test-csr-random-start

.PHONY: test-csr test-csr-random-start

test-csr:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SEED)"
	$(SIM_RUN) -f $(CSR_FILES) --top tb_csr --seed $(SEED) 2>&1 | tee $(BUILD)/$@/sim.log

test-csr-random-start:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(SEED), random start state"
	$(SIM_RUN) -f $(CSR_FILES) --top tb_csr --seed $(SEED) \
	  $(call SIM_RANDOM_START,$(SEED),ehn_ras_csr) 2>&1 | tee $(BUILD)/$@/sim.log
