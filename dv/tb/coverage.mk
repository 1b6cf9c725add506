# Line, branch and cover-point coverage of the top-level tests

COV_DIR := $(BUILD)/coverage
COV_BIN := $(COV_DIR)/obj/Vehn_top
COV_SV := $(TB_SV) $(TB_DIR)/ehn_tb_cover.sv
COV_EXCLUDE := $(TB_DIR)/coverage_exclude.txt
# The coverage set-up code is one huge function unless it is split, and the compiler then takes
# tens of minutes over it. The set-up code runs once, so it keeps the default of no optimization:
# the harness's -O1 reaches it through -CFLAGS, which is dropped here, and OPT_FAST still gives -O1 to
# the model's run-time code and to the harness.
COV_VFLAGS := $(subst -CFLAGS -O1 , ,$(TB_VFLAGS)) --coverage-line --coverage-user --output-split-cfuncs 2000
COV_RUNS := $(TOP_TESTS:%=$(COV_DIR)/runs/%.dat)
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

.PHONY: coverage coverage-build coverage-run

coverage: $(COV_RUNS) $(TB_DIR)/coverage_summary.py $(COV_EXCLUDE)
	@cat $(TOP_TESTS:%=$(COV_DIR)/runs/%.status) > $(COV_DIR)/runs.txt
	@echo "coverage: merging $(words $(COV_RUNS)) runs"
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_RUNS)
	$(VERILATOR_COVERAGE) --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	$(PYTHON) $(TB_DIR)/coverage_summary.py --data $(COV_DIR)/merged.dat --files $(TOP_FILES) \
	  --runs $(COV_DIR)/runs.txt --exclude $(COV_EXCLUDE) --covers $(TB_DIR)/ehn_tb_cover.sv \
	  --known-unhit "$(KNOWN_UNHIT)" --out $(COV_DIR)/summary.txt

coverage-build: $(COV_BIN)

coverage-run: $(COV_RUNS)

$(COV_BIN): $(TB_SRCS) $(TB_HDRS) $(COV_SV) $(TB_RTL) $(TOP_FILES) $(TB_DIR)/test.mk $(TB_DIR)/coverage.mk $(wildcard sw/*.h)
	@mkdir -p $(COV_DIR)/obj
	@echo "coverage: building the harness with Verilator line, branch and cover-point coverage"
	$(VERILATOR) $(COV_VFLAGS) -Mdir $(COV_DIR)/obj -f $(TOP_FILES) $(COV_SV) $(abspath $(TB_SRCS)) -o Vehn_top

# Each top-level test runs once, in this harness. The run leaves its verdict in NAME.status and its
# coverage data in NAME.dat, and test-top-NAME passes or fails by the verdict. A failing test still
# counts toward coverage. A run that writes no coverage data fails here.
$(COV_DIR)/runs/%.dat: $(COV_BIN)
	@mkdir -p $(COV_DIR)/runs $(BUILD)/test-top-$*
	@rm -f $@ $(COV_DIR)/runs/$*.status
	@echo "test-top-$*: seed $(TOP_SEED_$*)"
	@start=$$(date +%s); \
	if EHN_COVERAGE_FILE=$@ $(COV_BIN) --test $* --seed $(TOP_SEED_$*) 2>&1 | tee $(BUILD)/test-top-$*/run.log; then \
	  echo "$* PASS" > $(COV_DIR)/runs/$*.status; \
	else \
	  echo "$* FAIL" > $(COV_DIR)/runs/$*.status; \
	fi; \
	echo "test-top-$*: $$(cut -d' ' -f2 $(COV_DIR)/runs/$*.status) in $$(( $$(date +%s) - start )) s"
	@test -s $@ || { echo "test-top-$*: wrote no coverage data" >&2; exit 1; }

ifneq ($(TOP_HARNESS),sim)
$(TOP_TESTS:%=test-top-%): test-top-%: $(COV_DIR)/runs/%.dat
	@grep -qx "$* PASS" $(COV_DIR)/runs/$*.status || { echo "test-top-$*: FAIL, see $(BUILD)/test-top-$*/run.log" >&2; exit 1; }
endif
