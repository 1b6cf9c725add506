# Tool commands

# Simulator
SIM_RUN := poppy sim
SIM_VERILATE := poppy verilate
# Netlist runs with the kit's cell models: timing paths and checks off, and no
# lint stop on the models' text
SIM_GATE_FLAGS := -nospecify
SIM_GATE_VFLAGS := -Wno-lint -Wno-style --no-timing

# Options of a simulator run whose named modules start from a random state, given the seed and the modules
SIM_RANDOM_START = --two-state=random:$(1) $(addprefix --two-state-module ,$(2))

# Synthesis, and its lint for latches, loops and bad drivers
SYNTH := gatesyn
SYNTH_LINT := gatesyn lint --rules chip --no-latches
# Option that reads one file of library cell models, trusted and not judged
SYNTH_LINT_LIB := --ours
# Fails on a lint warning that elab does not accept, given the lint log
SYNTH_LINT_CHECK := tools/synth_lint_check.sh

# Router
PNR := laypnr

# Equivalence checker, and the script that writes the reference and proves a netlist against it
EQUIV := eqcheck
EQUIV_RUN := tools/equiv.sh

# Tools that lint, test and elab need
CI_TOOLS := poppy gatesyn

.PHONY: tools-check

# Check that each tool is on the path and log its version
tools-check:
	@for tool in $(CI_TOOLS); do \
	  if ! command -v $$tool >/dev/null; then \
	    echo "tools-check: $$tool is not on PATH" >&2; \
	    exit 1; \
	  fi; \
	  echo "tools-check: $$($$tool --version 2>&1 | head -n 1)"; \
	done
