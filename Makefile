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

# Compiler cache for the simulator builds, kept in the build folder so that a clean clone starts empty. The
# unit testbenches and the mutant copies share the simulator's own run-time objects through it.
CCACHE ?= $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
# Hash paths relative to each build folder, as the mutant copies do, so that the layout-size harness takes the
# C++ objects that the unchanged copy's harness left in the cache, or leaves its own for it
export CCACHE_BASEDIR ?= $(abspath .)
endif

# Unit testbenches run for seconds, so their Verilator builds leave the C++ unoptimized. OPT_SLOW is given
# the same -O0 that the compiler applies by default, so that the fast and slow precompiled headers are built by
# one command line and the compiler cache builds only the first.
UNIT_VFLAGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 -MAKEFLAGS OPT_SLOW=-O0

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
	@echo "make model  protocol, tag-pipe and DVM models (outside CI)"
	@echo "make synth  full-size synthesis at the slow corner, reports in build/synth"
	@echo "make synth-slice  synthesis of $(SLICE) in the layout build, reports in build/synth-slice"
	@echo "make pnr    layout of $(SLICE) at both corners, its report check and the equivalence proof (outside CI)"
	@echo "make gate-level  the synthesized $(SLICE) from X through reset, and one top-level test (outside CI)"
	@echo "make formal proofs of the shared modules, pool, memif order, ingress credits, monitor, tracker order"
	@echo "            and victim buffer, and the mutant equivalence proofs"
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

# Layout of the slice at both corners, its checks and its equivalence with the RTL (outside CI)
LAYOUT_CONFIG := syn/layout/config.mk
PNR_DIR := $(BUILD)/pnr
PNR_WORK := $(PNR_DIR)/flow
PNR_RESULTS := $(PNR_WORK)/results/asap7/$(SLICE)/base
PNR_REPORTS := $(PNR_WORK)/reports/asap7/$(SLICE)/base
PNR_LOGS := $(PNR_WORK)/logs/asap7/$(SLICE)/base
PNR_THREADS ?= 4
PNR_NETLIST := $(SLICE_SYNTH_DIR)/$(SLICE).v
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) WORK_HOME=$(abspath $(PNR_WORK)) \
  OPENROAD_EXE=$$(command -v $(PNR)) NUM_CORES=$(PNR_THREADS) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST))

.PHONY: pnr pnr-flow pnr-check pnr-equiv

pnr: synth-slice
	$(MAKE) --no-print-directory pnr-flow
	$(MAKE) --no-print-directory pnr-check
	$(MAKE) --no-print-directory pnr-equiv
	@echo "pnr: done, figures in $(PNR_DIR)/figures.txt"

# Place and route the synthesized netlist, timing it with the slice constraints as they are. The flow runs as
# a job of its own process group, so that an interrupt or a stop of make ends all of it and the run time is
# still written.
pnr-flow:
	@test -f $(PNR_NETLIST) || { echo "pnr-flow: no netlist $(PNR_NETLIST), run make synth-slice" >&2; exit 1; }
	@rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_RESULTS) $(PNR_DIR)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr-flow: $(SLICE) from $(PNR_NETLIST) with $(PNR_THREADS) threads, log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); \
	  runtime() { echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/runtime_s; }; \
	  stop() { \
	    kill -TERM -- -$$flow 2> /dev/null || true; \
	    wait $$flow || true; \
	    runtime; \
	    echo "pnr-flow: interrupted after $$(cat $(PNR_DIR)/runtime_s) s" >&2; \
	    exit $$1; \
	  }; \
	  set -m; \
	  { $(PNR_FLOW) -o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc finish \
	    2>&1 | tee $(PNR_DIR)/flow.log; } & \
	  flow=$$!; \
	  trap 'stop 130' INT; \
	  trap 'stop 143' TERM; \
	  status=0; \
	  wait $$flow || status=$$?; \
	  runtime; \
	  if [ $$status -ne 0 ]; then echo "pnr-flow: failed after $$(cat $(PNR_DIR)/runtime_s) s" >&2; exit $$status; fi
	@echo "pnr-flow: routed in $$(cat $(PNR_DIR)/runtime_s) s"

# Read the figures off the routed layout and fail on any violation
pnr-check:
	@test -f $(PNR_RESULTS)/6_final.odb || { echo "pnr-check: no routed layout, run make pnr-flow" >&2; exit 1; }
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/layout/figures.tcl) RUN_LOG_NAME_STEM=figures > /dev/null
	python3 syn/layout/check_layout.py --figures $(PNR_LOGS)/figures.log --drc $(PNR_REPORTS)/5_route_drc.rpt \
	  --runtime $(PNR_DIR)/runtime_s --out $(PNR_DIR)/figures.txt

# Prove the routed netlist equal to the RTL by way of the netlist that the layout started from. The layout
# removes logic that drives nothing, after which the synthesis stages no longer lead to the routed netlist.
pnr-equiv:
	$(EQUIV_RUN) $(PNR_DIR)/equiv $(SLICE) $(SLICE_FILES) $(PNR_RESULTS)/1_2_yosys.v $(SLICE_SYNTH_DIR)/stages \
	  "$(PARAMS_layout:-G%=%)" "$(SLICE_MACRO_LIBS)" "$(SYNTH_LIBS) $(SLICE_MACRO_LIBS)" $(PNR_RESULTS)/6_final.v

# Gate-level runs of the synthesized slice (outside CI): a reset from an unknown state with the kit's cell
# models, and one top-level test in the harness
GATE_DIR := $(BUILD)/gate-level
GATE_NETLIST := $(SLICE_SYNTH_DIR)/$(SLICE).v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_CELLS_2STATE := $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) $(GATE_CELL_DIR)/dff.v
GATE_TEST ?= random
GATE_SEED ?= $(TOP_SEED_$(GATE_TEST))
GATE_BIN := $(GATE_DIR)/harness/Vehn_top
GATE_VFLAGS := $(subst --top-module ehn_top,--top-module $(SLICE),$(TB_VFLAGS)) --prefix Vehn_top \
  -CFLAGS "$(TB_SLICE_CFLAGS)" $(SIM_GATE_VFLAGS)

.PHONY: gate-level gate-reset gate-test

gate-level: gate-reset gate-test
	@echo "gate-level: done"

gate-reset:
	@test -f $(GATE_NETLIST) || { echo "gate-reset: no netlist $(GATE_NETLIST), run make synth-slice" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)/reset
	@echo "gate-reset: $(GATE_NETLIST) from an unknown state with the kit's cell models"
	$(SIM_RUN) $(SIM_GATE_FLAGS) --top ehn_gate_reset_tb $(GATE_CELLS) $(MACRO_MODEL_FILES) $(GATE_NETLIST) \
	  dv/gate/ehn_gate_reset_tb.sv 2>&1 | tee $(GATE_DIR)/reset/run.log
	@grep -q '^gate-reset: PASS' $(GATE_DIR)/reset/run.log || { echo "gate-reset: FAIL" >&2; exit 1; }

$(GATE_BIN): $(GATE_NETLIST) $(TB_SRCS) $(TB_HDRS) dv/gate/ehn_gate_observers.sv dv/gate/gate_vb_bind.py
	@mkdir -p $(GATE_DIR)/harness
	python3 dv/gate/gate_vb_bind.py $(GATE_NETLIST) $(GATE_DIR)/ehn_gate_vb_bind.sv
	@echo "gate-test: building the harness around the netlist of $(SLICE)"
	$(SIM_VERILATE) $(GATE_VFLAGS) -Mdir $(GATE_DIR)/harness rtl/ehn_pkg.sv $(GATE_CELLS_2STATE) \
	  $(MACRO_MODEL_FILES) $(GATE_NETLIST) dv/gate/ehn_gate_observers.sv $(GATE_DIR)/ehn_gate_vb_bind.sv \
	  $(abspath $(TB_SRCS)) -o Vehn_top

gate-test: $(GATE_BIN)
	@echo "gate-test: $(GATE_TEST) on the netlist of $(SLICE), seed $(GATE_SEED)"
	$(GATE_BIN) --test $(GATE_TEST) --seed $(GATE_SEED) 2>&1 | tee $(GATE_DIR)/test.log
