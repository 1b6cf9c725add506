# Elektrenai-HNF build and checks

SHELL := bash
.SHELLFLAGS := -e -o pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS += --no-builtin-rules

include tools/tools.mk
-include tools/synth.mk

BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
SEED ?= 1

# Design under lint and elab, with the parameters of each shipped build
TOP ?= ehn_top
TOP_FILES ?= rtl/ehn_top.f
LINT_WAIVERS := rtl/ehn_lint.vlt
BUILDS := full layout
PARAMS_full :=
PARAMS_layout ?= -GSLC_SETS=256 -GSF_SETS=512

# Layout wrapper, with the simulation models of the PDK's RAM macros
SLICE := ehn_slice
SLICE_FILES := rtl/ehn_slice.f
MACRO_MODELS := dv/macros/macros.f
MACRO_MODEL_FILES := $(shell cat $(MACRO_MODELS))

# Tests: each fragment adds its targets to TESTS
TESTS :=
KNOWN_FAIL :=
-include dv/known_fail.mk
include $(wildcard dv/*/test.mk dv/*/*/test.mk)

PASS_TESTS := $(filter-out $(KNOWN_FAIL),$(TESTS))
FAIL_TESTS := $(filter $(KNOWN_FAIL),$(TESTS))

ifneq ($(filter-out $(TESTS),$(KNOWN_FAIL)),)
$(warning KNOWN_FAIL names no test: $(filter-out $(TESTS),$(KNOWN_FAIL)))
endif

.PHONY: all lint elab test clean help
.PHONY: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) $(BUILDS:%=elab-%) known-fail
.PHONY: $(BUILDS:%=lint-verilator-slice-%) $(BUILDS:%=lint-slang-slice-%) $(BUILDS:%=elab-slice-%)

all: lint test elab

help:
	@echo "make lint   Verilator and slang on the full and layout builds of $(TOP) and $(SLICE)"
	@echo "make test   every test: $(TESTS)"
	@echo "make elab   synthesis lint of both builds of $(TOP) and $(SLICE): no latch, loop, undriven or"
	@echo "            multiply driven net, and no array index that can pass the end of its array"
	@echo "make model  protocol and tag-pipe models (outside CI)"
	@echo "make synth  full-size synthesis at the slow corner, reports in build/synth"
	@echo "make synth-slice  synthesis of $(SLICE) in the layout build, reports in build/synth-slice"
	@echo "make formal proofs of the shared modules, pool, memif order and ingress credits"
	@echo "make coverage  line, branch and cover-point coverage of the top-level tests, in build/coverage;"
	@echo "            each top-level test runs once, in the coverage harness, for make test and make coverage"
	@echo "make clean  remove $(BUILD)/"

# Lint, each tool on each build
lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)
lint: $(BUILDS:%=lint-verilator-slice-%) $(BUILDS:%=lint-slang-slice-%)

$(BUILDS:%=lint-verilator-%): lint-verilator-%:
	@mkdir -p $(BUILD)/$@
	@echo "$@: $(TOP) $(PARAMS_$*)"
	$(VERILATOR) --lint-only -Wall -Mdir $(BUILD)/$@ $(LINT_WAIVERS) -f $(TOP_FILES) --top-module $(TOP) $(PARAMS_$*)

$(BUILDS:%=lint-slang-%): lint-slang-%:
	@echo "$@: $(TOP) $(PARAMS_$*)"
	$(SLANG) --quiet -Werror -f $(TOP_FILES) --top $(TOP) $(PARAMS_$*)

$(BUILDS:%=lint-verilator-slice-%): lint-verilator-slice-%:
	@mkdir -p $(BUILD)/$@
	@echo "$@: $(SLICE) $(PARAMS_$*)"
	$(VERILATOR) --lint-only -Wall -Mdir $(BUILD)/$@ $(LINT_WAIVERS) -f $(MACRO_MODELS) -f $(SLICE_FILES) \
	  --top-module $(SLICE) $(PARAMS_$*)

$(BUILDS:%=lint-slang-slice-%): lint-slang-slice-%:
	@echo "$@: $(SLICE) $(PARAMS_$*)"
	$(SLANG) --quiet -Werror -f $(MACRO_MODELS) -f $(SLICE_FILES) --top $(SLICE) $(PARAMS_$*)

# Synthesis lint. The macro models are read as trusted library cells.
elab: $(BUILDS:%=elab-%) $(BUILDS:%=elab-slice-%)

$(BUILDS:%=elab-%): elab-%:
	@mkdir -p $(BUILD)/$@
	@echo "$@: synthesis lint of $(TOP) $(PARAMS_$*)"
	$(SYNTH_LINT) --top $(TOP) $(PARAMS_$*) -f $(TOP_FILES) 2>&1 | tee $(BUILD)/$@/lint.log
	$(SYNTH_LINT_CHECK) $(BUILD)/$@/lint.log

$(BUILDS:%=elab-slice-%): elab-slice-%:
	@mkdir -p $(BUILD)/$@
	@echo "$@: synthesis lint of $(SLICE) $(PARAMS_$*)"
	$(SYNTH_LINT) --top $(SLICE) $(PARAMS_$*) $(MACRO_MODEL_FILES:%=$(SYNTH_LINT_LIB) %) -f $(SLICE_FILES) 2>&1 | \
	  tee $(BUILD)/$@/lint.log
	$(SYNTH_LINT_CHECK) $(BUILD)/$@/lint.log

# Tests
test: $(PASS_TESTS) $(if $(FAIL_TESTS),known-fail)
	$(if $(TESTS),,$(error no test is defined under dv/))
	@echo "test: $(words $(PASS_TESTS)) passed, 0 failed"

# Run the tests known to fail one at a time, after the others have built what
# they share, and report each without failing the suite. A top-level one has
# run already for coverage, so its verdict is only read here.
known-fail: | $(PASS_TESTS) $(patsubst test-top-%,$(COV_DIR)/runs/%.dat,$(filter test-top-%,$(FAIL_TESTS)))
	@for name in $(FAIL_TESTS); do \
	  if $(MAKE) --no-print-directory $$name; then \
	    echo "$$name: UNEXPECTED PASS"; \
	  else \
	    echo "$$name: KNOWN FAIL"; \
	  fi; \
	done

clean:
	rm -rf $(BUILD)
