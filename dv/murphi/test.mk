# Murphi models (make model, outside CI)

MURPHI_DIR := dv/murphi
MURPHI_BUILD := build/murphi
MURPHI_MODELS := ehn_protocol ehn_pipe
MURPHI_LIMIT := 300
MURPHI_TARGETS := $(addprefix model-,$(MURPHI_MODELS))

.PHONY: model $(MURPHI_TARGETS)

model: $(MURPHI_TARGETS)

# Each checker runs on one thread so that its time is the time on one core.
$(MURPHI_TARGETS): model-%: $(MURPHI_DIR)/%.m
	@command -v rumur > /dev/null || { echo "model: rumur is missing (apt-get install rumur)"; exit 1; }
	@mkdir -p $(MURPHI_BUILD)
	@echo "model: generating the $* checker"
	@rumur --threads 1 --pack-state off --output $(MURPHI_BUILD)/$*.c $<
	@echo "model: compiling the $* checker"
	@$(CC) -std=c11 -O2 -mcx16 -o $(MURPHI_BUILD)/$* $(MURPHI_BUILD)/$*.c -lpthread
	@echo "model: checking $* (limit $(MURPHI_LIMIT) s)"
	@log=$(MURPHI_BUILD)/$*.log; start=$$(date +%s); \
	timeout $(MURPHI_LIMIT) $(MURPHI_BUILD)/$* > $$log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' $$log | tail -n 1); \
	if [ $$rc -eq 124 ]; then \
	  echo "model: $* FAILED, still running after $(MURPHI_LIMIT) s"; exit 1; \
	fi; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $$log; then \
	  grep -A 2 "error trace for" $$log; \
	  echo "model: $* FAILED, trace in $$log"; exit 1; \
	fi; \
	echo "model: $* passed, $$states states in $$seconds s"
