# Target measurements at full size

TARGET_BUILD ?= build/targets
TARGET_SIM := $(TARGET_BUILD)/vl/top/sim
TARGET_TABLES := dv/tests/cases/tables_full.txt
TARGET_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +tables=$(TARGET_TABLES)

# TARGET_SIMULATOR=vl, the default, runs the Verilator model built below. TARGET_SIMULATOR=sim compiles the same
# testbench at full size in the simulator and runs it there, about 3.5 times as fast at full size.
TARGET_SIMULATOR ?= vl
ifeq ($(TARGET_SIMULATOR),sim)
TARGET_DEP :=
TARGET_RUN = $(call sim_run,$(SIM_LIST) -f $(TOP_TB_LIST),tb,$(SEED),$(FULL),+tables=$(TARGET_TABLES))
else ifeq ($(TARGET_SIMULATOR),vl)
TARGET_DEP = $(TARGET_SIM)
TARGET_RUN = $(TARGET_SIM) $(TARGET_RUN_FLAGS)
else
$(error TARGET_SIMULATOR must be vl or sim)
endif

.PHONY: targets target-rate target-rate-base target-detect target-latency target-bright target-bright-alpha12 tier-targets \
	target-tier-detect target-tier-latency tier-check-rate tier-check-detect tier-check-latency input-rate target-restart restart-rate \
	fill-bound fill-places fill-worst fill-search restart-ring fill-pairs

targets: target-rate target-rate-base target-detect target-latency target-bright

$(TARGET_SIM): $(HDL_SOURCES)
	@mkdir -p $(@D)
	@echo "targets: building the testbench at full size in $(@D)"
	$(VERILATOR) $(VL_FLAGS) -f $(SIM_LIST) -f $(TOP_TB_LIST) --top-module tb \
		$(foreach p,$(FULL),-G$(p)) -Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 \
		|| (tail -40 $(@D)/build.log; exit 1)

# 2,048 spectra at 2,097 cycles each, with drain, and every tier enabled on the default tier tables
target-rate: $(TARGET_DEP)
	@mkdir -p $(TARGET_BUILD)
	set -o pipefail; $(TARGET_RUN) +test=target_rate +max_cycles=6000000 | tee $(TARGET_BUILD)/rate.log

# The same 2,048 spectra with every tier disabled, as after reset
target-rate-base: $(TARGET_DEP)
	@mkdir -p $(TARGET_BUILD)
	set -o pipefail; $(TARGET_RUN) +test=target_rate_base +max_cycles=6000000 | tee $(TARGET_BUILD)/rate_base.log

# 64 blocks at 1,100 cycles per spectrum, then the float model on the dump
#
# The float model runs even when the simulation fails, so that a reference
# model mismatch does not hide the detection figures. Either failure fails the target.
target-detect: $(TARGET_DEP)
	@rm -rf $(TARGET_BUILD)/detect && mkdir -p $(TARGET_BUILD)/detect
	set -o pipefail; $(TARGET_RUN) +test=target_detect +max_cycles=24000000 \
		+dump=$(TARGET_BUILD)/detect | tee $(TARGET_BUILD)/detect.log; sim_status=$$?; \
	python3 dv/model/float_model.py $(TARGET_BUILD)/detect --require-strong \
		| tee $(TARGET_BUILD)/detect_float.log; float_status=$$?; \
	echo "targets: detection simulation status $$sim_status, float model status $$float_status"; \
	test $$sim_status -eq 0 && test $$float_status -eq 0

# 26 blocks, the last 22 at 2,097 cycles per spectrum, with one candidate and no other record in the sweep of the
# S/N 100 pulse
target-latency: $(TARGET_DEP)
	@mkdir -p $(TARGET_BUILD)
	set -o pipefail; $(TARGET_RUN) +test=target_latency +max_cycles=16000000 \
		| tee $(TARGET_BUILD)/latency.log

# A top-level test at the reduced size, then the float model on its dump
float-top-%: | $(BUILD)/vl/top/sim
	@rm -rf $(BUILD)/float/$* && mkdir -p $(BUILD)/float/$*
	set -o pipefail; $(BUILD)/vl/top/sim $(VL_RUN_FLAGS) +seed=$(SEED) +test=$* +dump=$(BUILD)/float/$* \
		| tee $(BUILD)/float/$*/sim.log
	set -o pipefail; python3 dv/model/float_model.py $(BUILD)/float/$* | tee $(BUILD)/float/$*/float.log

# S/N 100 pulses at three DMs, then the two storms, at 1,100 cycles per spectrum
#
# Each test sets its own watchdog and runs even when the one before failed. Any failure fails the target.
BRIGHT_TESTS := bright_dm storm_impulse storm_sigma

target-bright: $(TARGET_DEP)
	@mkdir -p $(TARGET_BUILD)
	@status=0; for test in $(BRIGHT_TESTS); do \
		echo "targets: $$test at full size"; \
		set -o pipefail; $(TARGET_RUN) +test=$$test +period=1100 \
			| tee $(TARGET_BUILD)/$$test.log || status=1; \
	done; \
	echo "targets: bright and storm runs ended with status $$status"; exit $$status

# The bright pulse at ALPHA_SHIFT 12, at 1,100 cycles per spectrum, outside the targets
target-bright-alpha12: $(TARGET_DEP)
	@mkdir -p $(TARGET_BUILD)
	set -o pipefail; $(TARGET_RUN) +test=bright_alpha12 +period=1100 +max_cycles=16000000 \
		| tee $(TARGET_BUILD)/bright_alpha12.log

# ---------------------------------------------------------------- tier targets
TARGET_TIER_TABLES := dv/tests/cases/tables_tiers_full.txt
TIER_FLOAT_FLAGS := --require-strong --per-tier

tier-targets: target-tier-detect target-tier-latency

# 30 pulses in each tier's DM range with the impairments of target-detect, at 2,097 cycles per spectrum because
# the tier passes need most of the block time. The run is 344 blocks long: tier 3's top trials need 272 blocks
# of history before their statistics are valid, then the pulses fill a window of 64 blocks.
target-tier-detect: $(TARGET_DEP)
	@rm -rf $(TARGET_BUILD)/tier_detect && mkdir -p $(TARGET_BUILD)/tier_detect
	set -o pipefail; $(TARGET_RUN) +test=target_tier_detect +max_cycles=200000000 \
		+dump=$(TARGET_BUILD)/tier_detect | tee $(TARGET_BUILD)/tier_detect.log; sim_status=$$?; \
	python3 dv/model/float_model.py $(TARGET_BUILD)/tier_detect --tier-tables $(TARGET_TIER_TABLES) \
		$(TIER_FLOAT_FLAGS) --min-tier-pulses 30 | tee $(TARGET_BUILD)/tier_detect_float.log; float_status=$$?; \
	echo "targets: tier detection simulation status $$sim_status, float model status $$float_status"; \
	test $$sim_status -eq 0 && test $$float_status -eq 0

# A base pulse and two pulses in each tier, at a block start and a block end, all at 2,097 cycles per spectrum,
# 170 blocks in all
target-tier-latency: $(TARGET_DEP)
	@mkdir -p $(TARGET_BUILD)
	set -o pipefail; $(TARGET_RUN) +test=target_tier_latency +max_cycles=100000000 \
		| tee $(TARGET_BUILD)/tier_latency.log

# Reduced-size tries of the three tier tests, to check that each runs and checks what it says. They give no
# target figure. The detection try places 6 pulses per tier in a window of 16 blocks.
TIER_CHECK_DIR := $(BUILD)/tier_check
TIER_CHECK_FLAGS = $(VL_RUN_FLAGS) +seed=$(SEED) +reduced_check +verilator+coverage+file+$(TIER_CHECK_DIR)/coverage.dat

tier-check-rate: | $(BUILD)/vl/top/sim
	@mkdir -p $(TIER_CHECK_DIR)
	set -o pipefail; $(BUILD)/vl/top/sim $(TIER_CHECK_FLAGS) +test=target_rate +max_cycles=3000000 \
		| tee $(TIER_CHECK_DIR)/rate.log

tier-check-detect: | $(BUILD)/vl/top/sim
	@rm -rf $(TIER_CHECK_DIR)/detect && mkdir -p $(TIER_CHECK_DIR)/detect
	set -o pipefail; $(BUILD)/vl/top/sim $(TIER_CHECK_FLAGS) +test=target_tier_detect +tier_pulses=6 +tier_window=16 \
		+max_cycles=14000000 +dump=$(TIER_CHECK_DIR)/detect | tee $(TIER_CHECK_DIR)/detect.log; sim_status=$$?; \
	python3 dv/model/float_model.py $(TIER_CHECK_DIR)/detect --tier-tables dv/tests/cases/tables_tiers_reduced.txt \
		$(TIER_FLOAT_FLAGS) --min-tier-pulses 6 | tee $(TIER_CHECK_DIR)/detect_float.log; float_status=$$?; \
	echo "tier check: detection simulation status $$sim_status, float model status $$float_status"; \
	test $$sim_status -eq 0 && test $$float_status -eq 0

tier-check-latency: | $(BUILD)/vl/top/sim
	@mkdir -p $(TIER_CHECK_DIR)
	set -o pipefail; $(BUILD)/vl/top/sim $(TIER_CHECK_FLAGS) +test=target_tier_latency +max_cycles=12000000 \
		| tee $(TIER_CHECK_DIR)/latency.log

# ---------------------------------------------------------------- input rate
# Shortest sustained spectrum period, longest burst at the port's beat rate and the shortest jump that
# overflows, with single-packet spectra and a memory that never stalls, at both sizes in the simulator
INPUT_RATE_DIR := $(BUILD)/input_rate

input-rate:
	@mkdir -p $(INPUT_RATE_DIR)
	set -o pipefail; $(call sim_run,$(SIM_LIST) -f $(TOP_TB_LIST),tb,$(SEED),$(REDUCED),+test=input_rate \
		+max_cycles=40000000) | tee $(INPUT_RATE_DIR)/reduced.log
	set -o pipefail; $(call sim_run,$(SIM_LIST) -f $(TOP_TB_LIST),tb,$(SEED),$(FULL),+test=input_rate \
		+tables=$(TARGET_TABLES) +max_cycles=200000000) | tee $(INPUT_RATE_DIR)/full.log

# ---------------------------------------------------------------- restart fills
# A restart near a block end with SPECTRUM_PERIOD 0 and 2,306, then an input outage of 770 spectra with the
# resume at the live index, then a restart followed by a jump over an outage, a stream start near a block end
# with every tier on and the restart and jump again with every tier on, each with single-packet spectra every
# 2,097 cycles and no packet lost to overflow
RESTART_PACING := 0 2306
RESTART_FILL_TESTS := fill_jump tier_fill_start tier_fill_jump

target-restart: $(TARGET_DEP)
	@mkdir -p $(TARGET_BUILD)
	@status=0; for pacing in $(RESTART_PACING); do \
		echo "targets: restart_fill at full size, SPECTRUM_PERIOD $$pacing"; \
		set -o pipefail; $(TARGET_RUN) +test=restart_fill +spectrum_period=$$pacing +max_cycles=6000000 \
			| tee $(TARGET_BUILD)/restart_$$pacing.log || status=1; \
	done; \
	echo "targets: outage_fill at full size"; \
	set -o pipefail; $(TARGET_RUN) +test=outage_fill +max_cycles=8000000 \
		| tee $(TARGET_BUILD)/outage_fill.log || status=1; \
	for test in $(RESTART_FILL_TESTS); do \
		echo "targets: $$test at full size"; \
		set -o pipefail; $(TARGET_RUN) +test=$$test | tee $(TARGET_BUILD)/$$test.log || status=1; \
	done; \
	echo "targets: restart and outage runs ended with status $$status"; exit $$status

# The shortest spectrum periods at which restart_fill and outage_fill lose no packet, at both sizes. Override a
# period to try another, for example RESTART_PERIOD_REDUCED=140.
RESTART_PERIOD_REDUCED ?= 151
OUTAGE_PERIOD_REDUCED ?= 138
RESTART_PERIOD_FULL ?= 551
OUTAGE_PERIOD_FULL ?= 509
RESTART_RATE_DIR := $(BUILD)/restart_rate

restart-rate:
	@mkdir -p $(RESTART_RATE_DIR)
	@status=0; \
	for run in restart_fill:$(RESTART_PERIOD_REDUCED) outage_fill:$(OUTAGE_PERIOD_REDUCED); do \
		test=$${run%%:*}; period=$${run##*:}; \
		echo "restart rate: $$test at 256 channels, $$period cycles per spectrum"; \
		set -o pipefail; $(call sim_run,$(SIM_LIST) -f $(TOP_TB_LIST),tb,$(SEED),$(REDUCED),+test=$$test \
			+period=$$period) | tee $(RESTART_RATE_DIR)/$${test}_reduced.log || status=1; \
	done; \
	for run in restart_fill:$(RESTART_PERIOD_FULL) outage_fill:$(OUTAGE_PERIOD_FULL); do \
		test=$${run%%:*}; period=$${run##*:}; \
		echo "restart rate: $$test at 1,024 channels, $$period cycles per spectrum"; \
		set -o pipefail; $(call sim_run,$(SIM_LIST) -f $(TOP_TB_LIST),tb,$(SEED),$(FULL),+test=$$test \
			+period=$$period +tables=$(TARGET_TABLES) +max_cycles=8000000) | tee $(RESTART_RATE_DIR)/$${test}_full.log \
			|| status=1; \
	done; \
	echo "restart rate: runs ended with status $$status"; exit $$status

# ---------------------------------------------------------------- fill bound
# The longest jump over an outage that the specification gives for each ring, at the place of least margin (an
# outage at block offset 255), with the reference model, and the same run 40 spectra beyond it, which counts its
# overflows without the model and must lose a packet. Each entry of FILL_BOUND_RINGS is a TM_TILES, with :tiers for
# every tier on. With every tier on the figure lies below a jump that lost nothing, not below the longest, so the run
# beyond it is left out.
FILL_BOUND_RINGS ?= 32 48 64 128 64:tiers
FILL_BOUND_BEYOND ?= 40

fill-bound: $(TARGET_DEP)
	@mkdir -p $(TARGET_BUILD)
	@status=0; \
	for ring in $(FILL_BOUND_RINGS); do \
		tiles=$${ring%%:*}; tiers=; \
		case $$ring in *:tiers) tiers=+tiers;; esac; \
		beyonds="0 $(FILL_BOUND_BEYOND)"; \
		if [ -n "$$tiers" ]; then \
			beyonds=0; \
			echo "targets: no run beyond the longest jump with every tier on, whose longest jump was not searched"; \
		fi; \
		for beyond in $$beyonds; do \
			if [ $$beyond -eq 0 ]; then counting=; else counting="+beyond=$$beyond +count_overflow"; fi; \
			log=$(TARGET_BUILD)/bound_$${tiles}$${tiers:+_tiers}_$$beyond.log; \
			echo "targets: jump_bound at full size, TM_TILES $$tiles$${tiers:+ with every tier on}," \
				"$$beyond spectra beyond the longest jump"; \
			start=$$(date +%s); \
			set -o pipefail; $(TARGET_RUN) +test=jump_bound +tm_tiles=$$tiles $$tiers $$counting | tee $$log; \
			run_status=$$?; \
			echo "targets: TM_TILES $$tiles$${tiers:+ with tiers}, $$beyond beyond:" \
				"$$(grep -o 'OVERFLOW [0-9][0-9]*' $$log | head -1), status $$run_status, $$(($$(date +%s) - start)) s"; \
			test $$run_status -eq 0 || status=1; \
		done; \
	done; \
	echo "targets: fill bound runs ended with status $$status"; exit $$status

# ---------------------------------------------------------------- fills over outage places
# Runs of fill_places.py, in the simulator, at full size unless FILL_SIZE=reduced. Each run counts overflows without
# the reference model. FILL_JOBS runs go at once, each on about two processor cores.
#   fill-places   the stated longest jump of every ring in FILL_BOUND_RINGS at every place of the grid (must lose
#                 nothing)
#   fill-worst    FILL_MARGIN spectra above the stated longest jump of every ring in FILL_WORST_RINGS at block offset
#                 255, the place of least margin, after FILL_WORST_LIVES spectra (must lose nothing), and one spectrum
#                 more (must lose). With every tier on at full size the longest jump was not searched, so that ring
#                 is left out there.
#   fill-search   the smallest longest jump over the grid for every ring
#   restart-ring  a restart at every place of the grid with FILL_RESTART_TILES (must lose nothing) and with 8 tile
#                 slots fewer (must lose)
#   fill-pairs    two jumps of FILL_PAIR_JUMP at the reset values, the second FILL_PAIR_JUMP spectra after the first
#                 resume (must lose nothing), half as far (must lose), and 100 spectra after it with silences as long
#                 as the jump at the full rate (must lose nothing)
# The grid is every FILL_OFFSET_STEP-th block offset of the first missing spectrum, and offset 255, after each of
# FILL_LIVES spectra, and FILL_TIER_LIVES with every tier on, whose passes repeat every eight blocks.
FILL_SIZE ?= full
FILL_JOBS ?= 4
FILL_LIVES ?= 300,600,900,1200
FILL_WORST_LIVES ?= 600,1200
FILL_WORST_RINGS ?= $(if $(filter reduced,$(FILL_SIZE)),32 48 64 128 64:tiers,32 48 64 128)
FILL_MARGIN ?= 32
FILL_TIER_LIVES ?= 300,556,812,1068,1324,1580,1836,2092
FILL_OFFSET_STEP ?= 16
FILL_RESTART_TILES ?= 48
FILL_RESTART_OFFSETS ?= 0,128,224,255
FILL_PAIR_JUMP ?= 1000
FILL_PAIR_PERIOD = $(if $(filter reduced,$(FILL_SIZE)),524,2097)
FILL_PAIR_SILENCE = $(shell echo $$(($(FILL_PAIR_JUMP) * $(FILL_PAIR_PERIOD))))
FILL_SEARCH_START ?= 1600
FILL_PLACES_DIR := $(BUILD)/fill_places/$(FILL_SIZE)
ifeq ($(FILL_SIZE),full)
FILL_RUN = $(call sim_run,$(SIM_LIST) -f $(TOP_TB_LIST),tb,$(SEED),$(FULL),+tables=$(TARGET_TABLES))
else ifeq ($(FILL_SIZE),reduced)
FILL_RUN = $(call sim_run,$(SIM_LIST) -f $(TOP_TB_LIST),tb,$(SEED),$(REDUCED),)
else
$(error FILL_SIZE must be full or reduced)
endif
FILL_PLACES_AT = python3 dv/top/fill_places.py --run '$(FILL_RUN)' --jobs $(FILL_JOBS)
FILL_PLACES = $(FILL_PLACES_AT) --offsets 0:255:$(FILL_OFFSET_STEP),255

# Lives and options of one FILL_BOUND_RINGS entry in $$ring, into $$tiles and $$grid, with the lives $(1) without tiers
define fill_ring_grid
tiles=$${ring%%:*}; grid="--tiles $$tiles --lives $(1)"; \
case $$ring in *:tiers) grid="--tiles $$tiles --tiers --lives $(FILL_TIER_LIVES)";; esac
endef

fill-places:
	@status=0; \
	for ring in $(FILL_BOUND_RINGS); do \
		$(call fill_ring_grid,$(FILL_LIVES)); \
		echo "fill places: stated longest jump, $(FILL_SIZE) size, TM_TILES $$ring"; \
		$(FILL_PLACES) check --stated $$grid --logs $(FILL_PLACES_DIR)/check_$${ring/:/_} || status=1; \
	done; \
	echo "fill places: runs ended with status $$status"; exit $$status

fill-worst:
	@status=0; \
	for ring in $(FILL_WORST_RINGS); do \
		$(call fill_ring_grid,$(FILL_WORST_LIVES)); \
		echo "fill places: $(FILL_MARGIN) spectra above the stated jump at offset 255, $(FILL_SIZE) size, TM_TILES $$ring"; \
		$(FILL_PLACES_AT) check --stated --plusargs +margin=$(FILL_MARGIN) --offsets 255 $$grid \
			--logs $(FILL_PLACES_DIR)/worst_$${ring/:/_} || status=1; \
		echo "fill places: one spectrum more, which must lose packets"; \
		$(FILL_PLACES_AT) check --expect-loss --stated --plusargs +margin=$$(($(FILL_MARGIN) + 1)) --offsets 255 $$grid \
			--logs $(FILL_PLACES_DIR)/worst_more_$${ring/:/_} || status=1; \
	done; \
	echo "fill places: runs ended with status $$status"; exit $$status

fill-search:
	@status=0; \
	for ring in $(FILL_BOUND_RINGS); do \
		$(call fill_ring_grid,$(FILL_LIVES)); \
		echo "fill places: search, $(FILL_SIZE) size, TM_TILES $$ring, from a jump of $(FILL_SEARCH_START)"; \
		$(FILL_PLACES) search --jump $(FILL_SEARCH_START) $$grid --logs $(FILL_PLACES_DIR)/search_$${ring/:/_} \
			|| status=1; \
	done; \
	echo "fill places: runs ended with status $$status"; exit $$status

restart-ring:
	@status=0; \
	echo "fill places: restarts with $(FILL_RESTART_TILES) tile slots, $(FILL_SIZE) size"; \
	$(FILL_PLACES) restart --tiles $(FILL_RESTART_TILES) --lives $(FILL_LIVES) \
		--restart-offsets $(FILL_RESTART_OFFSETS) --logs $(FILL_PLACES_DIR)/restart_$(FILL_RESTART_TILES) || status=1; \
	echo "fill places: restarts with $$(($(FILL_RESTART_TILES) - 8)) tile slots, which must lose packets"; \
	$(FILL_PLACES) restart --expect-loss --tiles $$(($(FILL_RESTART_TILES) - 8)) --lives $(FILL_LIVES) \
		--restart-offsets $(FILL_RESTART_OFFSETS) --logs $(FILL_PLACES_DIR)/restart_fewer || status=1; \
	echo "fill places: runs ended with status $$status"; exit $$status

fill-pairs:
	@status=0; \
	echo "fill places: jumps of $(FILL_PAIR_JUMP), the second $(FILL_PAIR_JUMP) spectra after the first, $(FILL_SIZE) size"; \
	$(FILL_PLACES) pairs --tiles 64 --lives $(FILL_LIVES) --jump $(FILL_PAIR_JUMP) --second-jump $(FILL_PAIR_JUMP) \
		--spacings $(FILL_PAIR_JUMP) --logs $(FILL_PLACES_DIR)/pairs || status=1; \
	echo "fill places: the same with the second jump half as far, which must lose packets"; \
	$(FILL_PLACES) pairs --expect-loss --tiles 64 --lives $(FILL_LIVES) --jump $(FILL_PAIR_JUMP) \
		--second-jump $(FILL_PAIR_JUMP) --spacings $$(($(FILL_PAIR_JUMP) / 2)) --logs $(FILL_PLACES_DIR)/pairs_sooner \
		|| status=1; \
	echo "fill places: the same with silences as long as the first jump at the full rate, the second 100 spectra later"; \
	$(FILL_PLACES) pairs --tiles 64 --lives $(FILL_LIVES) --jump $(FILL_PAIR_JUMP) --second-jump $(FILL_PAIR_JUMP) \
		--spacings 100 --silence $(FILL_PAIR_SILENCE) --second-silence $(FILL_PAIR_SILENCE) \
		--logs $(FILL_PLACES_DIR)/pairs_silent || status=1; \
	echo "fill places: runs ended with status $$status"; exit $$status
