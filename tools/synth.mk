# Full-size synthesis, included by the top-level Makefile

FLOW_HOME ?= /opt/orfs/flow
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_DIR = $(BUILD)/synth
SYNTH_SDC = syn/ehn_top.sdc
SYNTH_THREADS ?= 2

# Slow corner (SS, 0.63 V, 100 C) of the RVT cells, as WC_NLDM_LIB_FILES of
# the platform's config.mk; the first file sets the time unit (ps)
SYNTH_LIBS := \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Cells that the platform keeps out of layouts (DONT_USE_CELLS)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: synth synth-slice

synth:
	@for lib in $(SYNTH_LIBS); do \
	  if [ ! -f $$lib ]; then echo "synth: missing library $$lib (set FLOW_HOME)" >&2; exit 1; fi; \
	done
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(TOP) at full size, log in $(SYNTH_DIR)/synth.log"
	$(SYNTH) tools/synth.tcl top=$(TOP) files=$(TOP_FILES) sdc=$(SYNTH_SDC) out=$(SYNTH_DIR) \
	  reset=i_rst_n threads=$(SYNTH_THREADS) "libs=$(SYNTH_LIBS)" "dont_use=$(SYNTH_DONT_USE)" \
	  2>&1 | tee $(SYNTH_DIR)/synth.log
	@estimate=$$(grep -m1 '\[FLOW-040\]' $(SYNTH_DIR)/synth.log) || \
	  { echo "synth: no layout estimate in $(SYNTH_DIR)/synth.log" >&2; exit 1; }; \
	  echo "Layout estimate: $${estimate#*] }" | tee -a $(SYNTH_DIR)/summary.txt
	@echo "synth: done, see $(SYNTH_DIR)/summary.txt"

# Layout build of the layout wrapper, with the RAM macros of the PDK as library
# cells, read last since the first library sets the time unit
SLICE_SYNTH_DIR = $(BUILD)/synth-slice
SLICE_MACRO_LIBS = $(foreach model,$(MACRO_MODEL_FILES),$(SYNTH_LIB_DIR)/$(basename $(notdir $(model))).lib)

synth-slice:
	@for lib in $(SYNTH_LIBS) $(SLICE_MACRO_LIBS); do \
	  if [ ! -f $$lib ]; then echo "synth-slice: missing library $$lib (set FLOW_HOME)" >&2; exit 1; fi; \
	done
	@rm -rf $(SLICE_SYNTH_DIR)
	@mkdir -p $(SLICE_SYNTH_DIR)
	@echo "synth-slice: $(SLICE) $(PARAMS_layout), log in $(SLICE_SYNTH_DIR)/synth.log"
	$(SYNTH) tools/synth.tcl top=$(SLICE) files=$(SLICE_FILES) sdc=$(SYNTH_SDC) out=$(SLICE_SYNTH_DIR) \
	  reset=i_rst_n threads=$(SYNTH_THREADS) "libs=$(SYNTH_LIBS) $(SLICE_MACRO_LIBS)" \
	  "dont_use=$(SYNTH_DONT_USE)" "params=$(PARAMS_layout:-G%=%)" stages=$(SLICE_SYNTH_DIR)/stages \
	  2>&1 | tee $(SLICE_SYNTH_DIR)/synth.log
	@estimate=$$(grep -m1 '\[FLOW-040\]' $(SLICE_SYNTH_DIR)/synth.log) || \
	  { echo "synth-slice: no layout estimate in $(SLICE_SYNTH_DIR)/synth.log" >&2; exit 1; }; \
	  echo "Layout estimate: $${estimate#*] }" | tee -a $(SLICE_SYNTH_DIR)/summary.txt
	@echo "synth-slice: done, see $(SLICE_SYNTH_DIR)/summary.txt"
