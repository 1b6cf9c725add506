# Mutant runs

# Units whose share of the mutants runs in CI
MUTANT_UNITS ?= common snoop tagpipe link ras_csr memif databuf atomic slc sf tracker ingress stash
MUTANT_TABLE := dv/mutants/table.tsv
PYTHON ?= python3

TESTS += test-mutants

.PHONY: test-mutants

test-mutants:
	@mkdir -p $(BUILD)/mutants
	@echo "$@: units $(MUTANT_UNITS)"
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" --out $(BUILD)/mutants
