# Top-level tests of the slice

TB_DIR := dv/tb
TB_BUILD := $(BUILD)/tb-top
TB_SRCS := $(wildcard $(TB_DIR)/*.cpp)
TB_HDRS := $(wildcard $(TB_DIR)/*.h)
TB_SV := $(TB_DIR)/ehn_tb_vb_observer.sv
TB_RTL := $(shell cat $(TOP_FILES))
TB_CFLAGS := -std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath sw)
TB_VFLAGS := --cc --exe --build -j 2 --assert --top-module ehn_top -Wno-fatal \
  -CFLAGS "$(TB_CFLAGS)" -CFLAGS -O1 -MAKEFLAGS OPT_FAST=-O1
TB_BIN := $(TB_BUILD)/Vehn_top

# Fixed seed of each test
TOP_TESTS := random hot retry-one-class retry-classes sf-thrash bi-wb snp-cu reset rand-init errors
TOP_SEED_random := 11
TOP_SEED_hot := 12
TOP_SEED_retry-one-class := 21
TOP_SEED_retry-classes := 22
TOP_SEED_sf-thrash := 31
TOP_SEED_bi-wb := 41
TOP_SEED_snp-cu := 42
TOP_SEED_reset := 51
TOP_SEED_rand-init := 52
TOP_SEED_errors := 61

# Error paths
TOP_TESTS += mem-errors link-parity sram-flips error-mode watchdog drain credit-fairness-floors sf-degrade \
  registers
TOP_SEED_mem-errors := 71
TOP_SEED_link-parity := 72
TOP_SEED_sram-flips := 73
TOP_SEED_error-mode := 74
TOP_SEED_watchdog := 75
TOP_SEED_drain := 76
TOP_SEED_credit-fairness-floors := 77
TOP_SEED_sf-degrade := 78
TOP_SEED_registers := 79

TESTS += $(TOP_TESTS:%=test-top-%)

.PHONY: tb-top tb-top-verilator $(TOP_TESTS:%=test-top-%)

tb-top: $(TB_BIN)

$(TB_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_SV) $(TB_RTL) $(TOP_FILES) $(TB_DIR)/test.mk
	@mkdir -p $(TB_BUILD)
	@echo "tb-top: building the harness with the simulator"
	$(SIM_VERILATE) $(TB_VFLAGS) -Mdir $(TB_BUILD) -f $(TOP_FILES) $(TB_SV) $(abspath $(TB_SRCS)) -o Vehn_top

# The same harness under Verilator, for coverage
tb-top-verilator: $(TB_SRCS) $(TB_HDRS) $(TB_SV) $(TB_RTL)
	@mkdir -p $(BUILD)/tb-top-verilator
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(BUILD)/tb-top-verilator -f $(TOP_FILES) $(TB_SV) $(abspath $(TB_SRCS)) -o Vehn_top

$(TOP_TESTS:%=test-top-%): test-top-%: $(TB_BIN)
	@mkdir -p $(BUILD)/test-top-$*
	@echo "test-top-$*: seed $(TOP_SEED_$*)"
	$(TB_BIN) --test $* --seed $(TOP_SEED_$*) 2>&1 | tee $(BUILD)/test-top-$*/run.log

include $(TB_DIR)/coverage.mk
