# DVM unit test

DVM_FILES := dv/unit/dvm/files.f
DVM_RTL := rtl/ehn_pkg.sv rtl/ehn_rr_arb.sv rtl/ehn_err_merge.sv rtl/ehn_dvm_cast.sv rtl/ehn_dvm.sv
DVM_SEED := 1

TESTS += test-dvm test-dvm-verilator

.PHONY: test-dvm test-dvm-verilator lint-dvm

test-dvm:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(DVM_SEED)"
	$(SIM_RUN) -f $(DVM_FILES) --top tb_dvm --seed $(DVM_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

# Start every register from a random value in the Verilator run
test-dvm-verilator:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator build, seed $(DVM_SEED), random start state"
	$(VERILATOR) --binary --timing --assert $(UNIT_VFLAGS) -Mdir $(BUILD)/$@ -o tb -f $(DVM_FILES) --top-module tb_dvm > $(BUILD)/$@/build.log 2>&1 || { tail -n 40 $(BUILD)/$@/build.log; exit 1; }
	$(BUILD)/$@/tb +verilator+seed+$(DVM_SEED) +verilator+rand+reset+2 2>&1 | tee $(BUILD)/$@/sim.log

# Lint of the unit alone, until the top level instantiates it
lint: lint-dvm

lint-dvm:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator and slang on ehn_dvm"
	$(VERILATOR) --lint-only -Wall -Mdir $(BUILD)/$@ $(LINT_WAIVERS) $(DVM_RTL) --top-module ehn_dvm
	$(SLANG) --quiet -Werror $(DVM_RTL) --top ehn_dvm
