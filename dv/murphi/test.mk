# Murphi models (make model, outside CI)

MURPHI_DIR := dv/murphi
MURPHI_BUILD := build/murphi
MURPHI_LIMIT := 300

# The protocol model runs once per set of flows, each switched by a constant at its top:
# DCT_ON DMT_ON EXCL_ON STASH_WRITE_ON STASH_ONCE_ON ONCE_CLEAN_ON MAKE_UNIQUE_ON WRITE_UNIQUE_ON SHARED_VICTIM_ON
MURPHI_PROTOCOL_RUNS := flows exclusive stash-write stash-once
MURPHI_FLOWS_flows := true true false false false true true true true
MURPHI_FLOWS_exclusive := false false true false false false false true false
MURPHI_FLOWS_stash-write := false false false true false false true false false
MURPHI_FLOWS_stash-once := false false false false true false true false false
MURPHI_TARGETS := $(MURPHI_PROTOCOL_RUNS:%=model-ehn_protocol-%) model-ehn_pipe

.PHONY: model $(MURPHI_TARGETS)

model: $(MURPHI_TARGETS)

# Generate, compile and run one checker on one thread, so that its time is the time on one core
define murphi_check
	@command -v rumur > /dev/null || { echo "model: rumur is missing (apt-get install rumur)"; exit 1; }
	@echo "model: generating the $(1) checker"
	@rumur --threads 1 --pack-state off --output $(MURPHI_BUILD)/$(1).c $(MURPHI_BUILD)/$(1).m
	@echo "model: compiling the $(1) checker"
	@$(CC) -std=c11 -O2 -mcx16 -o $(MURPHI_BUILD)/$(1) $(MURPHI_BUILD)/$(1).c -lpthread
	@echo "model: checking $(1) (limit $(MURPHI_LIMIT) s)"
	@log=$(MURPHI_BUILD)/$(1).log; start=$$(date +%s); \
	rc=0; timeout $(MURPHI_LIMIT) $(MURPHI_BUILD)/$(1) > $$log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' $$log | tail -n 1); \
	if [ $$rc -eq 124 ]; then \
	  echo "model: $(1) FAILED, still running after $(MURPHI_LIMIT) s"; exit 1; \
	fi; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $$log; then \
	  grep -A 2 "error trace for" $$log; \
	  echo "model: $(1) FAILED, trace in $$log"; exit 1; \
	fi; \
	echo "model: $(1) passed, $$states states in $$seconds s"
endef

# Set the flow constants of one run in a copy of the protocol model
$(MURPHI_PROTOCOL_RUNS:%=model-ehn_protocol-%): model-ehn_protocol-%: $(MURPHI_DIR)/ehn_protocol.m
	@mkdir -p $(MURPHI_BUILD)
	@set -- $(MURPHI_FLOWS_$*); \
	sed -e "s/^  DCT_ON: .*/  DCT_ON: $$1;/" -e "s/^  DMT_ON: .*/  DMT_ON: $$2;/" \
	  -e "s/^  EXCL_ON: .*/  EXCL_ON: $$3;/" -e "s/^  STASH_WRITE_ON: .*/  STASH_WRITE_ON: $$4;/" \
	  -e "s/^  STASH_ONCE_ON: .*/  STASH_ONCE_ON: $$5;/" -e "s/^  ONCE_CLEAN_ON: .*/  ONCE_CLEAN_ON: $$6;/" \
	  -e "s/^  MAKE_UNIQUE_ON: .*/  MAKE_UNIQUE_ON: $$7;/" -e "s/^  WRITE_UNIQUE_ON: .*/  WRITE_UNIQUE_ON: $$8;/" \
	  -e "s/^  SHARED_VICTIM_ON: .*/  SHARED_VICTIM_ON: $$9;/" \
	  $< > $(MURPHI_BUILD)/ehn_protocol_$*.m
	$(call murphi_check,ehn_protocol_$*)

model-ehn_pipe: $(MURPHI_DIR)/ehn_pipe.m
	@mkdir -p $(MURPHI_BUILD)
	@cp $< $(MURPHI_BUILD)/ehn_pipe.m
	$(call murphi_check,ehn_pipe)

# The DVM model runs twice: one slot, so that DVMOps are retried and slots reused, and two slots for
# the order of the ring. Each run sets SLOT_COUNT and OP_LIMIT in a copy.
MURPHI_DVM_RUNS := retry order
MURPHI_DVM_retry := 1 2
MURPHI_DVM_order := 2 2
MURPHI_DVM_TARGETS := $(MURPHI_DVM_RUNS:%=model-ehn_dvm-%)

.PHONY: $(MURPHI_DVM_TARGETS)

model: $(MURPHI_DVM_TARGETS)

$(MURPHI_DVM_TARGETS): model-ehn_dvm-%: $(MURPHI_DIR)/ehn_dvm.m
	@mkdir -p $(MURPHI_BUILD)
	@set -- $(MURPHI_DVM_$*); \
	sed -e "s/^  SLOT_COUNT: .*/  SLOT_COUNT: $$1;/" -e "s/^  OP_LIMIT: .*/  OP_LIMIT: $$2;/" \
	  $< > $(MURPHI_BUILD)/ehn_dvm_$*.m
	$(call murphi_check,ehn_dvm_$*)
