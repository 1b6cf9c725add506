# Formal proofs, and the same properties in simulation

SBY ?= sby
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_UNITS := fifo rr_arb databuf_pool memif ingress

# Same-line order in the tracker and one entry per line in the victim buffer
FORMAL_UNITS += sf_vb tracker_order

# Ring order of the DVM slots, and Syncs only behind finished operations
FORMAL_UNITS += dvm

# Equivalence proofs of surviving mutants, each against a copy of the RTL with the row applied
FORMAL_MUTANTS := m15 m29 m33
FORMAL_MUTANTS += m45

# Hard limit for one proof file, in seconds; each .sby sets its own timeout too
FORMAL_TIMEOUT ?= 1200

FORMAL_PROVE := $(FORMAL_UNITS:%=formal-prove-%) $(FORMAL_MUTANTS:%=formal-prove-mutant_%)
FORMAL_SIM := $(FORMAL_UNITS:%=formal-sim-%)

.PHONY: formal $(FORMAL_PROVE) $(FORMAL_SIM)

formal: $(FORMAL_PROVE) $(FORMAL_SIM)
	@echo "formal: $(words $(FORMAL_PROVE)) proof files and $(words $(FORMAL_SIM)) simulations passed"

# Run the tasks of one proof file. SymbiYosys takes job slots from make for its
# tasks, so they run side by side only where a slot is free. It exits non-zero
# on a failed, undecided or timed-out task.
$(FORMAL_PROVE): formal-prove-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "$@: $(FORMAL_DIR)/$*.sby"
	cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby \
	  > $(abspath $(FORMAL_BUILD))/$*.log 2>&1 || { tail -n 30 $(abspath $(FORMAL_BUILD))/$*.log; exit 1; }
	@grep -h "DONE\|summary: Elapsed clock" $(FORMAL_BUILD)/$*.log | sed 's/^SBY [0-9:]* //'

$(FORMAL_SIM): formal-sim-%:
	@mkdir -p $(FORMAL_BUILD)/sim_$*
	@echo "$@: simulator, seed $(SEED)"
	$(SIM_RUN) -f $(FORMAL_DIR)/sim_$*.f --top sim_$* --seed $(SEED) 2>&1 | tee $(FORMAL_BUILD)/sim_$*/sim.log
