# Mutant runs

# Units whose share of the mutants runs in CI
MUTANT_UNITS ?= common snoop tagpipe link ras_csr memif databuf atomic slc sf tracker ingress stash dvm
MUTANT_TABLE := dv/mutants/table.tsv
PYTHON ?= python3

# Tests named by the runnable rows of those units. The mutant runs wait for them to pass in this tree,
# which stands for the run on an unchanged copy.
MUTANT_TESTS := $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " '!/^\#/ && $$1 != "id" && \
  $$8 ~ /^(open|killed|survived)$$/ && index(units, " " $$2 " ") { print $$7 }' $(MUTANT_TABLE) | sort -u)

TESTS += test-mutants

.PHONY: test-mutants

test-mutants: $(MUTANT_TESTS)
	@mkdir -p $(BUILD)/mutants
	@echo "$@: units $(MUTANT_UNITS)"
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" --out $(BUILD)/mutants \
	  $(if $(MUTANT_TESTS),--no-baseline)
