# DVM unit test

DVM_FILES := dv/unit/dvm/files.f
DVM_RTL := rtl/ehn_pkg.sv rtl/ehn_rr_arb.sv rtl/ehn_err_merge.sv rtl/ehn_dvm_cast.sv rtl/ehn_dvm.sv
DVM_SEED := 1

TESTS += test-dvm test-dvm-random-start

.PHONY: test-dvm test-dvm-random-start lint-dvm

test-dvm:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(DVM_SEED)"
	$(SIM_RUN) -f $(DVM_FILES) --top tb_dvm --seed $(DVM_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

# Start every register of the unit from a random value
test-dvm-random-start:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(DVM_SEED), random start state"
	$(SIM_RUN) -f $(DVM_FILES) --top tb_dvm --seed $(DVM_SEED) \
	  $(call SIM_RANDOM_START,$(DVM_SEED),ehn_dvm ehn_dvm_cast ehn_rr_arb ehn_err_merge) 2>&1 | tee $(BUILD)/$@/sim.log

# Lint of the unit alone
lint: lint-dvm

lint-dvm:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator and slang on ehn_dvm"
	$(VERILATOR) --lint-only -Wall -Mdir $(BUILD)/$@ $(LINT_WAIVERS) $(DVM_RTL) --top-module ehn_dvm
	$(SLANG) --quiet -Werror $(DVM_RTL) --top ehn_dvm
