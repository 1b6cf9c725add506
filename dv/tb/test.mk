# Top-level tests of the slice

TB_DIR := dv/tb
TB_BUILD := $(BUILD)/tb-top
TB_SRCS := $(wildcard $(TB_DIR)/*.cpp)
TB_HDRS := $(wildcard $(TB_DIR)/*.h)
TB_SV := $(TB_DIR)/ehn_tb_vb_observer.sv $(TB_DIR)/ehn_tb_perf_probe.sv
TB_RTL := $(shell cat $(TOP_FILES))
TB_CFLAGS := -std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath sw)
TB_VFLAGS := --cc --exe --build -j 2 --assert --top-module ehn_top -Wno-fatal \
  -CFLAGS "$(TB_CFLAGS)" -CFLAGS -O1 -MAKEFLAGS OPT_FAST=-O1
TB_BIN := $(TB_BUILD)/Vehn_top

# Fixed seed of each test
TOP_TESTS := random hot retry-one-class retry-classes sf-thrash bi-wb snp-cu reset rand-init errors
TOP_SEED_random := 11
TOP_SEED_hot := 12
TOP_SEED_retry-one-class := 21
TOP_SEED_retry-classes := 22
TOP_SEED_sf-thrash := 31
TOP_SEED_bi-wb := 41
TOP_SEED_snp-cu := 42
TOP_SEED_reset := 51
TOP_SEED_rand-init := 52
TOP_SEED_errors := 61

# Grant waits per retried request, and SF sets crowded past the victim buffer
TOP_TESTS += retry-one-class-single retry-classes-single
TOP_SEED_retry-one-class-single := 21
TOP_SEED_retry-classes-single := 22
TOP_TESTS += sf-crowded sf-crowded-exclusive sf-crowded-deep sf-victim-wake
TOP_SEED_sf-crowded := 505
TOP_SEED_sf-crowded-exclusive := 9
TOP_SEED_sf-crowded-deep := 3
TOP_SEED_sf-victim-wake := 261

# System-level cache: targets, directed cases and random traffic
TOP_TESTS += latency-slc-hit throughput slc-hit slc-policy slc-victim-race slc-pull slc-rmw slc-ce slc-data-ue \
  slc-tag-ue slc-scrub slc-modes slc-cmo slc-random-8 slc-random-32
TOP_SEED_latency-slc-hit := 81
TOP_SEED_throughput := 82
TOP_SEED_slc-hit := 83
TOP_SEED_slc-policy := 84
TOP_SEED_slc-victim-race := 85
TOP_SEED_slc-pull := 86
TOP_SEED_slc-rmw := 87
TOP_SEED_slc-ce := 88
TOP_SEED_slc-data-ue := 89
TOP_SEED_slc-tag-ue := 90
TOP_SEED_slc-scrub := 91
TOP_SEED_slc-modes := 92
TOP_SEED_slc-cmo := 93
TOP_SEED_slc-random-8 := 94
TOP_SEED_slc-random-32 := 95

# Rebuild the harness when the register map changes
$(TB_BIN): $(wildcard sw/*.h)

# Error paths
TOP_TESTS += mem-errors link-parity sram-flips error-mode watchdog drain credit-fairness-floors sf-degrade \
  registers
TOP_SEED_mem-errors := 71
TOP_SEED_link-parity := 72
TOP_SEED_sram-flips := 73
TOP_SEED_error-mode := 74
TOP_SEED_watchdog := 75
TOP_SEED_drain := 76
TOP_SEED_credit-fairness-floors := 77
TOP_SEED_sf-degrade := 78
TOP_SEED_registers := 79

# Protocol-model counterexamples
TOP_TESTS += copyback-listed-until-data pcrdgrant-before-retryack writeclean-keeps-owner readonce-snapshot \
  stash-declined-with-own-request readunique-waits-for-sharers sd-owner-keeps-sd dct-readunique-sole-holder
TOP_SEED_copyback-listed-until-data := 81
TOP_SEED_pcrdgrant-before-retryack := 82
TOP_SEED_writeclean-keeps-owner := 83
TOP_SEED_readonce-snapshot := 84
TOP_SEED_stash-declined-with-own-request := 85
TOP_SEED_readunique-waits-for-sharers := 86
TOP_SEED_sd-owner-keeps-sd := 87
TOP_SEED_dct-readunique-sole-holder := 88

# Victim buffer, write merges, memory write errors, floors and RSP backpressure
TOP_TESTS += vb-full write-merge mem-write-errors floor-change rsp-backpressure
TOP_SEED_vb-full := 91
TOP_SEED_write-merge := 92
TOP_SEED_mem-write-errors := 93
TOP_SEED_floor-change := 94
TOP_SEED_rsp-backpressure := 95

# Register block
TOP_TESTS += register-records
TOP_SEED_register-records := 96

# Lost responses, absorbing records and protocol records
TOP_TESTS += watchdog-lost-snoop stray-compack vb-watchdog db-merge-syndrome
TOP_SEED_watchdog-lost-snoop := 101
TOP_SEED_stray-compack := 102
TOP_SEED_vb-watchdog := 103
TOP_SEED_db-merge-syndrome := 104

# Direct transfers, exclusives and atomics
TOP_TESTS += latency-dct dct-forward dmt-compack dwt dmt-poison-write-waits watchdog-direct direct-fenced \
  direct-broadcast excl-two-stores excl-retry atomics random-direct random-direct-hot
TOP_SEED_latency-dct := 111
TOP_SEED_dct-forward := 112
TOP_SEED_dmt-compack := 113
TOP_SEED_dwt := 114
TOP_SEED_dmt-poison-write-waits := 115
TOP_SEED_watchdog-direct := 116
TOP_SEED_direct-fenced := 117
TOP_SEED_direct-broadcast := 123
TOP_SEED_excl-two-stores := 118
TOP_SEED_excl-retry := 119
TOP_SEED_atomics := 120
TOP_SEED_random-direct := 121
TOP_SEED_random-direct-hot := 122
# Error records, mode refusals, poison policy and reset
TOP_TESTS += error-records-arrays error-records-watchdogs mode-refusals
TOP_SEED_error-records-arrays := 111
TOP_SEED_error-records-watchdogs := 112
TOP_SEED_mode-refusals := 113
TOP_TESTS += poison-paths-poison poison-paths-error
TOP_SEED_poison-paths-poison := 114
TOP_SEED_poison-paths-error := 115
TOP_TESTS += reset-busy
TOP_SEED_reset-busy := 116

# Stash requests
TOP_TESTS += stash-write-full stash-write-ptl stash-once-unique stash-once-shared stash-declined-dirty-third \
  stash-invalid-target stash-target-holds stash-target-own-request stash-reset-busy random-stash stash-answer-errors \
  random-stash-hot stash-pull-derr
TOP_SEED_stash-write-full := 131
TOP_SEED_stash-write-ptl := 132
TOP_SEED_stash-once-unique := 133
TOP_SEED_stash-once-shared := 134
TOP_SEED_stash-declined-dirty-third := 135
TOP_SEED_stash-invalid-target := 136
TOP_SEED_stash-target-holds := 137
TOP_SEED_stash-target-own-request := 138
TOP_SEED_stash-reset-busy := 139
TOP_SEED_random-stash := 140
# Monitor grants, credits after a drain, fenced atomics and registers
TOP_TESTS += unique-grant-clears-monitor pcrdgrant-after-drain atomic-fenced-miss
TOP_SEED_unique-grant-clears-monitor := 131
TOP_SEED_pcrdgrant-after-drain := 132
TOP_SEED_atomic-fenced-miss := 133
TOP_TESTS += register-map drain-credits-owed
TOP_SEED_register-map := 134
TOP_SEED_stash-answer-errors := 141
TOP_SEED_random-stash-hot := 142
TOP_SEED_stash-pull-derr := 143
TOP_SEED_drain-credits-owed := 135

# Recovery target: bit flips in every array under mixed traffic
TOP_TESTS += recovery
TOP_SEED_recovery := 97

# Late data beats around a data-buffer line release, and corrected data-buffer rows
TOP_TESTS += late-beat-memory late-beat-write-data late-beat-retire db-row-writeback
TOP_SEED_late-beat-memory := 151
TOP_SEED_late-beat-write-data := 152
TOP_SEED_late-beat-retire := 153
TOP_SEED_db-row-writeback := 154

# Partial dirty lines in random traffic
TOP_TESTS += partial-random
TOP_SEED_partial-random := 171

# Partial dirty lines (UDP) and SnpRespDataPtl
TOP_TESTS += udp-writeback-hit udp-writeback-miss udp-read-once udp-read-clean udp-read-dirty udp-clean-shared \
  udp-clean-invalid udp-write-unique-ptl udp-atomic udp-stash-owner udp-stash-target udp-dct udp-poison-fill \
  udp-empty-beat udp-random
TOP_SEED_udp-writeback-hit := 151
TOP_SEED_udp-writeback-miss := 152
TOP_SEED_udp-read-once := 153
TOP_SEED_udp-read-clean := 154
TOP_SEED_udp-read-dirty := 155
TOP_SEED_udp-clean-shared := 156
TOP_SEED_udp-clean-invalid := 157
TOP_SEED_udp-write-unique-ptl := 158
TOP_SEED_udp-atomic := 159
TOP_SEED_udp-stash-owner := 160
TOP_SEED_udp-stash-target := 161
TOP_SEED_udp-dct := 162
TOP_SEED_udp-poison-fill := 163
TOP_SEED_udp-empty-beat := 164
TOP_SEED_udp-random := 165

# Watchdog expiry waiting for CompAck
TOP_TESTS += wdog-compack-read wdog-compack-dataless wdog-compack-snoop
TOP_SEED_wdog-compack-read := 181
TOP_SEED_wdog-compack-dataless := 182
TOP_SEED_wdog-compack-snoop := 183

# The absorb clear against the other entries of the line
TOP_TESTS += wdog-clear-younger wdog-clear-older wdog-clear-one-credit
TOP_SEED_wdog-clear-younger := 184
TOP_SEED_wdog-clear-older := 185
TOP_SEED_wdog-clear-one-credit := 211

# UD_PD after a partial line completed on an SLC hit
TOP_TESTS += udp-passdirty-slc
TOP_SEED_udp-passdirty-slc := 166
# Corrected data-buffer rows waiting for their write-back
TOP_TESTS += db-fix-waiting db-fix-reread db-fix-race db-fix-second-flip
TOP_SEED_db-fix-waiting := 181
TOP_SEED_db-fix-reread := 182
TOP_SEED_db-fix-race := 183
TOP_SEED_db-fix-second-flip := 184

# Corrected data-buffer rows of lines held until CompAck
TOP_TESTS += db-fix-held
TOP_SEED_db-fix-held := 185

# A second single-bit flip that only the re-read before the write-back finds
TOP_TESTS += db-fix-reread-count
TOP_SEED_db-fix-reread-count := 214

# Back-invalidation of a partial dirty line, and the RespErr of a completed partial line
TOP_TESTS += udp-backinv-none udp-backinv-all udp-backinv-hit udp-completed-error
TOP_SEED_udp-backinv-none := 167
TOP_SEED_udp-backinv-all := 168
TOP_SEED_udp-backinv-hit := 169
TOP_SEED_udp-completed-error := 170

# Containment after a watchdog expiry, and the window after the owner's answer
TOP_TESTS += contain-fwd-lost contain-late-data contain-late-data-slc contain-answered contain-fwd-window
TOP_SEED_contain-fwd-lost := 186
TOP_SEED_contain-late-data := 187
TOP_SEED_contain-late-data-slc := 188
TOP_SEED_contain-answered := 189
TOP_SEED_contain-fwd-window := 190

# Containment after the expiry of writes, dataless requests, atomics and stashes
TOP_TESTS += contain-write-full contain-write-ptl contain-clean-unique contain-make-unique contain-atomic \
  contain-atomic-load contain-stash
TOP_SEED_contain-write-full := 191
TOP_SEED_contain-write-ptl := 192
TOP_SEED_contain-clean-unique := 193
TOP_SEED_contain-make-unique := 194
TOP_SEED_contain-atomic := 195
TOP_SEED_contain-stash := 196
TOP_SEED_contain-atomic-load := 197

# Containment of dirty data dropped at an expiry, swept across the expiry
TOP_TESTS += contain-dirty-snoop contain-dirty-snoop-shared contain-dirty-snoop-ptl contain-dirty-writeback \
  contain-dirty-writeback-slc contain-dirty-writeback-ptl contain-dirty-writeclean
TOP_SEED_contain-dirty-snoop := 201
TOP_SEED_contain-dirty-snoop-shared := 202
TOP_SEED_contain-dirty-snoop-ptl := 203
TOP_SEED_contain-dirty-writeback := 204
TOP_SEED_contain-dirty-writeback-slc := 205
TOP_SEED_contain-dirty-writeback-ptl := 206
TOP_SEED_contain-dirty-writeclean := 207

# DVM broadcast
TOP_TESTS += dvm-random dvm-sync-storm dvm-rnd
TOP_SEED_dvm-random := 221
TOP_SEED_dvm-sync-storm := 222
TOP_SEED_dvm-rnd := 223

# Snoop data gather, stale listings of readers and held victim TxnIDs
TOP_TESTS += snoop-data-interleave snoop-data-refused-beat read-drops-listing vb-ids-held
TOP_SEED_snoop-data-interleave := 261
TOP_SEED_snoop-data-refused-beat := 262
TOP_SEED_read-drops-listing := 263
TOP_SEED_vb-ids-held := 264

# Containment of a snoop decided and not sent, and of two expiries in one tick
TOP_TESTS += contain-snoop-unsent contain-same-tick contain-snoop-queued
TOP_SEED_contain-snoop-unsent := 212
TOP_SEED_contain-same-tick := 213
TOP_SEED_contain-snoop-queued := 215

# DVM broadcast: directed cases, the design review's findings, the model's counterexample and the figures
TOP_TESTS += dvm-types dvm-illegal dvm-sync-behind dvm-slots-full dvm-out-of-order dvm-retried-before-sync \
  dvm-silent-target dvm-late-answer dvm-alias-beat dvm-alias-answer dvm-errors dvm-mode-change dvm-reset \
  dvm-latency dvm-broadcast-47 dvm-dct-latency
TOP_SEED_dvm-types := 231
TOP_SEED_dvm-illegal := 232
TOP_SEED_dvm-sync-behind := 233
TOP_SEED_dvm-slots-full := 234
TOP_SEED_dvm-out-of-order := 235
TOP_SEED_dvm-retried-before-sync := 236
TOP_SEED_dvm-silent-target := 237
TOP_SEED_dvm-late-answer := 238
TOP_SEED_dvm-alias-beat := 239
TOP_SEED_dvm-alias-answer := 240
TOP_SEED_dvm-errors := 241
TOP_SEED_dvm-mode-change := 242
TOP_SEED_dvm-reset := 243
TOP_SEED_dvm-latency := 244
TOP_SEED_dvm-broadcast-47 := 245
TOP_SEED_dvm-dct-latency := 246

# DVM Sync answers held for the participant's own requests across a drain
TOP_TESTS += dvm-sync-drain dvm-sync-drain-link
TOP_SEED_dvm-sync-drain := 247
TOP_SEED_dvm-sync-drain-link := 248

# Class floors at the register's limits, link errors on several channels in one cycle, and atomics in the
# error flow
TOP_TESTS += class-floor-extremes link-parity-channels atomic-error-flow
TOP_SEED_class-floor-extremes := 251
TOP_SEED_link-parity-channels := 252
TOP_SEED_atomic-error-flow := 253

# Grant waits with the tracker held full under even and split class floors
TOP_TESTS += fairness-floors-even fairness-floors-split
TOP_SEED_fairness-floors-even := 273
TOP_SEED_fairness-floors-split := 272

# Random credit grants under class floors, drains and floor changes
TOP_TESTS += grant-probe
TOP_SEED_grant-probe := 14

TESTS += $(TOP_TESTS:%=test-top-%)

.PHONY: tb-top $(TOP_TESTS:%=test-top-%)

tb-top: $(TB_BIN)

$(TB_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_SV) $(TB_RTL) $(TOP_FILES) $(TB_DIR)/test.mk
	@mkdir -p $(TB_BUILD)
	@echo "tb-top: building the harness with the simulator"
	$(SIM_VERILATE) $(TB_VFLAGS) -Mdir $(TB_BUILD) -f $(TOP_FILES) $(TB_SV) $(abspath $(TB_SRCS)) -o Vehn_top


# The same harness around the layout wrapper at the layout size. Its RAMs are inside the design, so the
# SRAM models only follow the SF writes, and no bit flips are injected.
TB_SLICE_BUILD := $(BUILD)/tb-slice
TB_SLICE_BIN := $(TB_SLICE_BUILD)/Vehn_top
TB_SLICE_SV := $(TB_SV) $(TB_DIR)/ehn_tb_sf_observer.sv
TB_SLICE_PARAMS := $(PARAMS_layout)
TB_SLICE_CFLAGS := -DEHN_TB_SLICE -DEHN_SLC_SETS=256 -DEHN_SF_SETS=512
TB_SLICE_VFLAGS := $(subst --top-module ehn_top,--top-module ehn_slice,$(TB_VFLAGS)) --prefix Vehn_top \
  -CFLAGS "$(TB_SLICE_CFLAGS)" $(TB_SLICE_PARAMS)
TB_SLICE_RTL := $(filter %.sv,$(shell cat $(MACRO_MODELS) $(SLICE_FILES))) $(TB_RTL)

.PHONY: tb-slice test-top-slice

tb-slice: $(TB_SLICE_BIN)

$(TB_SLICE_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_SLICE_SV) $(TB_SLICE_RTL) $(SLICE_FILES) $(TB_DIR)/test.mk
	@mkdir -p $(TB_SLICE_BUILD)
	@echo "tb-slice: building the harness around $(SLICE) at the layout size"
	$(SIM_VERILATE) $(TB_SLICE_VFLAGS) -Mdir $(TB_SLICE_BUILD) -f $(MACRO_MODELS) -f $(SLICE_FILES) $(TB_SLICE_SV) \
	  $(abspath $(TB_SRCS)) -o Vehn_top

test-top-slice: $(TB_SLICE_BIN)
	@mkdir -p $(BUILD)/test-top-slice
	@echo "test-top-slice: random traffic through $(SLICE), seed $(TOP_SEED_random)"
	$(TB_SLICE_BIN) --test random --seed $(TOP_SEED_random) 2>&1 | tee $(BUILD)/test-top-slice/run.log

TESTS += test-top-slice

# The top-level tests run in the coverage harness (coverage.mk), so that each runs once. With
# TOP_HARNESS=sim they run in the simulator's harness instead, as the mutant runs do.
TOP_HARNESS ?= coverage

ifeq ($(TOP_HARNESS),sim)
$(TOP_TESTS:%=test-top-%): test-top-%: $(TB_BIN)
	@mkdir -p $(BUILD)/test-top-$*
	@echo "test-top-$*: seed $(TOP_SEED_$*)"
	$(TB_BIN) --test $* --seed $(TOP_SEED_$*) 2>&1 | tee $(BUILD)/test-top-$*/run.log
endif

include $(TB_DIR)/coverage.mk
