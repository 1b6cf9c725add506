# Line and branch coverage of the top-level tests

COV_DIR := $(BUILD)/coverage
COV_BIN := $(COV_DIR)/obj/Vehn_top
# The coverage set-up code is one huge function unless it is split, and the compiler then takes
# tens of minutes over it
COV_VFLAGS := $(TB_VFLAGS) --coverage-line --coverage-user --output-split-cfuncs 2000
COV_RUNS := $(TOP_TESTS:%=$(COV_DIR)/runs/%.dat)
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

.PHONY: coverage coverage-build coverage-run

coverage: $(COV_RUNS) $(TB_DIR)/coverage_summary.py
	@cat $(TOP_TESTS:%=$(COV_DIR)/runs/%.status) > $(COV_DIR)/runs.txt
	@echo "coverage: merging $(words $(COV_RUNS)) runs"
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_RUNS)
	$(VERILATOR_COVERAGE) --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	$(PYTHON) $(TB_DIR)/coverage_summary.py --data $(COV_DIR)/merged.dat --files $(TOP_FILES) \
	  --runs $(COV_DIR)/runs.txt --out $(COV_DIR)/summary.txt

coverage-build: $(COV_BIN)

coverage-run: $(COV_RUNS)

$(COV_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_SV) $(TB_RTL) $(TOP_FILES) $(TB_DIR)/test.mk $(TB_DIR)/coverage.mk
	@mkdir -p $(COV_DIR)/obj
	@echo "coverage: building the harness with Verilator line and branch coverage"
	$(VERILATOR) $(COV_VFLAGS) -Mdir $(COV_DIR)/obj -f $(TOP_FILES) $(TB_SV) $(abspath $(TB_SRCS)) -o Vehn_top

# A failing test still counts toward coverage and is marked FAIL in runs.txt. A run that writes
# no coverage data fails the target.
$(COV_DIR)/runs/%.dat: $(COV_BIN)
	@mkdir -p $(COV_DIR)/runs
	@rm -f $@
	@echo "coverage: running $*, seed $(TOP_SEED_$*)"
	@if EHN_COVERAGE_FILE=$@ $(COV_BIN) --test $* --seed $(TOP_SEED_$*) > $(COV_DIR)/runs/$*.log 2>&1; then \
	  echo "$* PASS" > $(COV_DIR)/runs/$*.status; \
	else \
	  echo "$* FAIL" > $(COV_DIR)/runs/$*.status; \
	  echo "coverage: $* failed, see $(COV_DIR)/runs/$*.log"; \
	fi
	@test -s $@ || { echo "coverage: $* wrote no coverage data" >&2; exit 1; }
