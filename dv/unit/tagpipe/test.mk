# Tag-pipe unit test

TAGPIPE_FILES := dv/unit/tagpipe/files.f
TAGPIPE_SEED := 1

TESTS += test-tagpipe test-tagpipe-verilator

.PHONY: test-tagpipe test-tagpipe-verilator

test-tagpipe:
	@mkdir -p $(BUILD)/$@
	@echo "$@: simulator, seed $(TAGPIPE_SEED)"
	$(SIM_RUN) -f $(TAGPIPE_FILES) --top tb_tagpipe --seed $(TAGPIPE_SEED) 2>&1 | tee $(BUILD)/$@/sim.log

# Verilator starts every flop at a random value, so reset has to clear all control state.
# Its unique-case checks are off here: they also run at time 0, before reset, when the S4
# opcode copy (a one-hot data register without reset) holds random bits. The top-level
# harness keeps them, and a_table_op_onehot checks the copy once reset has ended.
test-tagpipe-verilator:
	@mkdir -p $(BUILD)/$@
	@echo "$@: Verilator build, seed $(TAGPIPE_SEED)"
	$(VERILATOR) --binary --timing --assert --no-assert-case $(UNIT_VFLAGS) -Mdir $(BUILD)/$@ -o tb -f $(TAGPIPE_FILES) \
	  --top-module tb_tagpipe > $(BUILD)/$@/build.log
	$(BUILD)/$@/tb +verilator+seed+$(TAGPIPE_SEED) +verilator+rand+reset+2 2>&1 | tee $(BUILD)/$@/sim.log
