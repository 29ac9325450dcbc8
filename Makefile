# Chilwa-SPS build and test

SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

# Reduced size for CI, full size for the target runs
REDUCED := NUM_CHANNELS=256 NUM_COARSE=8
FULL := NUM_CHANNELS=1024 NUM_COARSE=64
SIZE ?= $(REDUCED)

RTL_LIST := rtl/chl_top.f
SIM_LIST := rtl/chl_top_sim.f
TOP_TB_LIST := dv/top/files.f

include tools/flow.mk
include tools/layout.mk
include tools/split_equiv.mk

# Unit testbenches: dv/<unit>/files.f with top tb_chl_<unit>; the gate-level testbench has targets of its own
UNIT_DIRS := $(filter-out top model gate,$(notdir $(patsubst %/,%,$(dir $(wildcard dv/*/files.f)))))
MODEL_TOP := tb_model_selftest
TIER_MODEL_TOP := tb_tier_selftest
UNIT_TOP = $(if $(filter model,$(1)),$(MODEL_TOP),tb_chl_$(1))

# Top-level tests
TIER_TESTS := tier_smoke tier_dms tier_wrap tier_live tier_slverr tier_storm tier_edge
TOP_TESTS ?= smoke impair gap reset errors regs swap masked resync topdm straddle wrap bright bright_alpha12 noise_step outage \
	memfault quarantine timeouts vetoes bright_dm storm_impulse storm_sigma \
	headers decerr_reads decerr_writes unpaced stale_run overflow reset_read reset_pulse clusters trigger_full tables \
	restart_start restart_start_other paced_release alpha_limit s1_read_error sweep_ahead \
	span_double span_pulse span_overflow span_restart span_reset restart_fill outage_fill s1_late_write s1_write_timeout \
	s2_window_edge apb_read_wait fill_jump lead_jump resync_jump jump_place restart_ring jump_pair tier_fill_start \
	tier_fill_jump $(TIER_TESTS)

VERILATOR := verilator
VL_COMMON_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique
# A build on its own takes every core; the test builds share the job slots of make and the test runner
VL_FLAGS := $(VL_COMMON_FLAGS) -j $(JOBS)
COV_FLAGS := --coverage-line --coverage-user
VL_TEST_FLAGS := $(VL_COMMON_FLAGS) $(COV_FLAGS)
# Compile the unit models without optimization, because -Os takes up to three times as long to compile
# and most of their runs take seconds. The top-level model and the units whose runs grow past their
# compile time without it (10 to 15 times slower) keep -Os.
VL_UNOPTIMIZED_FLAGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
VL_OPTIMIZED_UNITS := bxs norm sb2
# Compile each unit model as one C++ file. Split into many files, each of them loads a precompiled header of
# over 100 MB, which costs several times the processor time of the model's own code.
VL_ONE_FILE_FLAGS := -MAKEFLAGS VM_PARALLEL_BUILDS=0
VL_UNIT_FLAGS = $(VL_ONE_FILE_FLAGS) $(if $(filter $(1),$(VL_OPTIMIZED_UNITS)),,$(VL_UNOPTIMIZED_FLAGS))
# Compile the top-level model in 16 groups of its C++ files, each loading the precompiled header once
VL_TOP_FLAGS := --output-groups 16
# The top-level model keeps line coverage, because the split ingest falls below 90% of its branches on the
# unit data alone
VL_TOP_COV_FLAGS := $(COV_FLAGS)
HDL_SOURCES := $(wildcard rtl/*.sv rtl/chk/*.sv rtl/*.f dv/*/*.sv dv/*/*.svh dv/*/*.f)
VL_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all ci lint test elab elab-reduced elab-full formal formal-long synth cycles clean help lint-verilator lint-slang \
	test-units test-top test-model

all: lint test elab

# Everything that CI runs
ci: lint test elab coverage formal mutants

help:
	@echo "make lint     Verilator -Wall and slang on the design at both sizes"
	@echo "make test     unit and top-level tests at the reduced size, in both simulators"
	@echo "make elab     synthesis reads the design and refuses latches, loops, undriven nets and reads past an array end"
	@echo "make formal   SymbiYosys proofs"
	@echo "make formal-long  the bounded proof of the whole tier unit (several minutes)"
	@echo "make coverage line and branch coverage per RTL file in Verilator"
	@echo "make mutants  the mutation table against each unit test"
	@echo "make synth    full-size synthesis and timing"
	@echo "make synth-reduced  synthesis at the reduced size"
	@echo "make pnr      unit-by-unit layout at full size, slow and fast corners"
	@echo "make equiv    routed netlists proved equal to their RTL"
	@echo "make split-equiv  refactored units proved equal to their RTL before the change (outside CI)"
	@echo "make gate-test    the synthesized top passes the register and stream test"
	@echo "make gate-xreset  the synthesized top leaves reset from X with every control output known"
	@echo "make cycles   cycles of every pass of both dedispersion stages at full size, and the worst block"

# ---------------------------------------------------------------- lint
LINT_WAIVERS := rtl/lint_waivers.vlt

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall, reduced size"
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) --top-module chl_top \
		$(foreach p,$(REDUCED),-G$(p))
	@echo "lint: Verilator -Wall, full size"
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) --top-module chl_top \
		$(foreach p,$(FULL),-G$(p))
	@echo "lint: Verilator -Wall, checkers bound"
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL $(LINT_WAIVERS) -f $(SIM_LIST) \
		--top-module chl_top $(foreach p,$(REDUCED),-G$(p))

# Waived: a default arm under unique case keeps X out of simulation, and
# casts that restate a width mark port and function boundaries
SLANG_FLAGS := -Wextra -Wno-case-redundant-default -Wno-useless-cast -Werror -q

lint-slang:
	@echo "lint: slang, reduced and full size, checkers bound"
	slang --top chl_top -f $(RTL_LIST) $(foreach p,$(REDUCED),-G $(p)) $(SLANG_FLAGS)
	slang --top chl_top -f $(RTL_LIST) $(foreach p,$(FULL),-G $(p)) $(SLANG_FLAGS)
	slang --top chl_top -f $(SIM_LIST) $(foreach p,$(REDUCED),-G $(p)) $(SLANG_FLAGS)

# ---------------------------------------------------------------- elab
# Check both sizes before failing, so that every refused line is seen
elab:
	@$(MAKE) --no-print-directory elab-reduced; reduced=$$?; \
	$(MAKE) --no-print-directory elab-full; full=$$?; \
	test $$reduced -eq 0 && test $$full -eq 0

elab-reduced:
	@echo "elab: reduced size"
	$(call elab_run,$(RTL_LIST),$(REDUCED),reduced)

elab-full:
	@echo "elab: full size"
	$(call elab_run,$(RTL_LIST),$(FULL),full)

# ---------------------------------------------------------------- tests
# Every Verilator model is built with coverage, and each run leaves its data file for make coverage
COV_DIR := $(BUILD)/coverage
COV_DATA = +verilator+coverage+file+$(COV_DIR)/dat/$(1).dat
VL_MODELS := $(UNIT_DIRS) model model_tier top
VL_BUILDS := $(foreach m,$(VL_MODELS),--build build-$(m)=$(BUILD)/vl/$(m)/sim)
UNIT_JOBS := $(foreach u,$(UNIT_DIRS),sim-$(u)=run-sim-$(u) vl-$(u)=run-vl-$(u)@build-$(u))
MODEL_JOBS := sim-model=run-sim-model vl-model=run-vl-model@build-model \
	sim-model_tier=run-sim-model_tier vl-model_tier=run-vl-model_tier@build-model_tier
TOP_JOBS := $(foreach t,$(TOP_TESTS),sim-top-$(t)=run-sim-top-$(t) vl-top-$(t)=run-vl-top-$(t)@build-top)
REGRESS = python3 dv/regress.py --parallel $(JOBS) --logs $(BUILD)/logs $(VL_BUILDS)

test:
	@echo "test: $(words $(UNIT_DIRS)) unit testbenches, the model self-test and $(words $(TOP_TESTS)) top-level tests, seed $(SEED)"
	$(REGRESS) $(UNIT_JOBS) $(MODEL_JOBS) $(TOP_JOBS)

test-units:
	$(REGRESS) $(UNIT_JOBS)

test-top:
	$(REGRESS) $(TOP_JOBS)

test-model:
	$(REGRESS) $(MODEL_JOBS)

# Build every Verilator model, for a run started by hand
vl-build-all: $(foreach m,$(VL_MODELS),$(BUILD)/vl/$(m)/sim)

run-sim-%:
	$(call sim_run,dv/$*/files.f,$(call UNIT_TOP,$*),$(SEED),,)

# Keep the run's plusargs beside its data, so that make coverage takes only data of the same run
define vl_run
@mkdir -p $(COV_DIR)/dat
@rm -f $(COV_DIR)/dat/$(1).dat
@echo "$(2)" > $(COV_DIR)/dat/$(1).args
$(BUILD)/vl/$(3)/sim $(2) $(call COV_DATA,$(1))
endef

run-vl-%: | $(BUILD)/vl/%/sim
	$(call vl_run,$*,$(VL_RUN_FLAGS) +seed=$(SEED),$*)

# The job slots of the caller reach the compile jobs through the leading +
$(BUILD)/vl/%/sim: dv/%/files.f $(HDL_SOURCES)
	@mkdir -p $(@D)
	@rm -f $@
	+$(VERILATOR) $(VL_TEST_FLAGS) $(call VL_UNIT_FLAGS,$*) -f dv/$*/files.f --top-module $(call UNIT_TOP,$*) \
		-Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

MODEL_TABLES = +tables_out=$(BUILD)/model/selftest_tables.txt

run-sim-model:
	@mkdir -p $(BUILD)/model
	$(call sim_run,dv/model/files.f,$(call UNIT_TOP,model),$(SEED),,$(MODEL_TABLES))

run-vl-model: | $(BUILD)/vl/model/sim
	@mkdir -p $(BUILD)/model
	$(BUILD)/vl/model/sim $(VL_RUN_FLAGS) $(MODEL_TABLES) +verilator+coverage+file+$(BUILD)/model/coverage.dat

# The tier self-test compares the model's tier part with vectors that the independent script writes
TIER_VECTORS = python3 dv/model/tier_check.py --seed $(SEED) --out $(BUILD)/model/$(1)

run-sim-model_tier:
	@mkdir -p $(BUILD)/model
	$(call TIER_VECTORS,tier_sim)
	$(call sim_run,dv/model/files_tier.f,$(TIER_MODEL_TOP),$(SEED),,+vectors=$(BUILD)/model/tier_sim)

run-vl-model_tier: | $(BUILD)/vl/model_tier/sim
	@mkdir -p $(BUILD)/model
	$(call TIER_VECTORS,tier_vl)
	$(BUILD)/vl/model_tier/sim $(VL_RUN_FLAGS) +vectors=$(BUILD)/model/tier_vl \
		+verilator+coverage+file+$(BUILD)/model/tier_coverage.dat

$(BUILD)/vl/model_tier/sim: dv/model/files_tier.f $(HDL_SOURCES)
	@mkdir -p $(@D)
	@rm -f $@
	+$(VERILATOR) $(VL_TEST_FLAGS) $(VL_ONE_FILE_FLAGS) $(VL_UNOPTIMIZED_FLAGS) -f dv/model/files_tier.f --top-module $(TIER_MODEL_TOP) \
		-Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

run-sim-top-%:
	$(call sim_run,$(SIM_LIST) -f $(TOP_TB_LIST),tb,$(SEED),$(SIZE),+test=$*)

run-vl-top-%: | $(BUILD)/vl/top/sim
	$(call vl_run,top-$*,$(VL_RUN_FLAGS) +seed=$(SEED) +test=$*,top)

$(BUILD)/vl/top/sim: $(HDL_SOURCES)
	@mkdir -p $(@D)
	@rm -f $@
	+$(VERILATOR) $(VL_COMMON_FLAGS) $(VL_TOP_COV_FLAGS) $(VL_TOP_FLAGS) -f $(SIM_LIST) -f $(TOP_TB_LIST) --top-module tb \
		$(foreach p,$(SIZE),-G$(p)) -Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 \
		|| (tail -40 $(@D)/build.log; exit 1)

# ---------------------------------------------------------------- measurements
# Compute cycles of every pass of both dedispersion stages at full size, then the worst block, which
# runs the base pass and all three tier passes, against the block time at 32.768 us (256 spectra of
# 2,097 cycles). A pass line missing from either log fails the target.
CYCLES_DIR := $(BUILD)/cycles
BLOCK_CYCLES := 536832

cycles:
	@mkdir -p $(CYCLES_DIR)
	@echo "cycles: stage 1 at full size, base pass and tier passes 1 to 3"
	set -o pipefail; $(call sim_run,dv/sb1/files.f,tb_chl_sb1_full,$(SEED),,+check) | tee $(CYCLES_DIR)/stage1.log
	@echo "cycles: stage 2 at full size, base pass and tier passes 1 to 3"
	set -o pipefail; $(call sim_run,dv/sb2/files.f,tb_chl_sb2_full,$(SEED),,) | tee $(CYCLES_DIR)/stage2.log
	@echo "cycles: worst block against $(BLOCK_CYCLES) cycles" | tee $(CYCLES_DIR)/summary.log
	@set -o pipefail; awk -v limit=$(BLOCK_CYCLES) ' \
		FNR == 1 { stage++ } \
		stage == 1 && /^  tier [0-3] pass done after [0-9]+ cycles, [0-9]+ compute cycles/ { note(1, $$2, $$6, $$8) } \
		stage == 2 && /^block full size:/ { pass = 0 } \
		stage == 2 && /^tier [1-3] pass full size:/ { pass = $$2 } \
		stage == 2 && /^  done after [0-9]+ cycles, [0-9]+ compute cycles/ && pass != "" { note(2, pass, $$3, $$5); pass = "" } \
		function note(s, p, total, compute) { if (!((s, p) in run)) { run[s, p] = total + 0; work[s, p] = compute + 0 } } \
		END { \
			status = 0; \
			for (s = 1; s <= 2; s++) { \
				sum = 0; \
				for (p = 0; p <= 3; p++) { \
					name = p == 0 ? "base pass" : "tier " p " pass"; \
					if (!((s, p) in run) || run[s, p] <= 0) { printf "cycles: stage %d %s missing from the log\n", s, name; status = 1; continue } \
					printf "cycles: stage %d %-11s %7d cycles from start to done, %7d compute cycles\n", s, name, run[s, p], work[s, p]; \
					sum += run[s, p] \
				} \
				printf "cycles: stage %d worst block %d of %d cycles (%.1f%%), %s\n", s, sum, limit, 100 * sum / limit, \
					sum <= limit ? "within the block time" : "OVER the block time"; \
				if (sum > limit) status = 1 \
			} \
			exit status \
		}' $(CYCLES_DIR)/stage1.log $(CYCLES_DIR)/stage2.log | tee -a $(CYCLES_DIR)/summary.log

# ---------------------------------------------------------------- formal
# The bounded proof of the whole tier unit takes several minutes, so it runs outside CI
FORMAL_LONG_JOBS := formal/tier_map/tier_write.sby
# The longest jobs go first, so that the short ones fill the other cores
FORMAL_FIRST := formal/mem_tracker/mem_tracker.sby formal/mem_write/mem_write.sby formal/mem_split/mem_split.sby
FORMAL_ALL := $(filter-out $(FORMAL_LONG_JOBS),$(wildcard formal/*/*.sby))
FORMAL_JOBS := $(filter $(FORMAL_ALL),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_ALL))
FORMAL_NAMES = $(basename $(notdir $(1)))

# Run the jobs side by side, one job slot each, then count the status that each job wrote
define formal_run
@test -n "$(1)" || (echo "formal: no proof jobs found"; echo "0 passed, 1 failed"; exit 1)
@echo "formal: $(words $(1)) proof jobs, $(JOBS) at a time"
-@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach n,$(call FORMAL_NAMES,$(1)),formal-job-$(n))
@passed=0; failed=0; \
for name in $(call FORMAL_NAMES,$(1)); do \
	status=$$(cat $(BUILD)/formal/$$name/status 2>/dev/null | cut -d' ' -f1); \
	if [ "$$status" = PASS ]; then passed=$$((passed + 1)); \
	else failed=$$((failed + 1)); echo "formal: $$name did not pass ($${status:-no status}), log $(BUILD)/formal/$$name.log"; fi; \
done; \
echo "$$passed passed, $$failed failed"; test $$failed -eq 0
endef

formal-job-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/formal/$* $(filter %/$*.sby,$(FORMAL_JOBS) $(FORMAL_LONG_JOBS)) > $(BUILD)/formal/$*.log 2>&1; \
	status=$$?; echo "formal: $* $$(tail -1 $(BUILD)/formal/$*.log | sed 's/.*DONE/DONE/'), $$(($$(date +%s) - start)) s"; \
	exit $$status

formal:
	$(call formal_run,$(FORMAL_JOBS))

formal-long:
	$(call formal_run,$(FORMAL_LONG_JOBS))

# ---------------------------------------------------------------- split equivalence
# The refactored units against their RTL before the change, outside CI. The equivalence checker
# runs first, and Yosys with ABC only where the checker gives no answer (SPLIT_ROUTE=checker or
# open runs one route alone).
SPLIT_BUILD := $(BUILD)/split_equiv
SPLIT_UNITS ?= bxs csr ingest seq sb2_mask sb2_tier_mask
SPLIT_SIZE ?= reduced
SPLIT_ROUTE ?= both
SPLIT_OPEN_TIMEOUT ?= 1800
SPLIT_ENGINE ?= dprove
SPLIT_OPEN = python3 formal/split_equiv/open_equiv.py $(1) $(SPLIT_SIZE) --build $(SPLIT_BUILD) \
	--timeout $(SPLIT_OPEN_TIMEOUT) --engine $(SPLIT_ENGINE)

.PHONY: split-equiv split-equiv-probe

split-equiv:
	@mkdir -p $(SPLIT_BUILD)
	@passed=0; failed=""; \
	for unit in $(SPLIT_UNITS); do \
		python3 formal/split_equiv/extract.py $$unit --build $(SPLIT_BUILD) || { failed="$$failed $$unit"; continue; }; \
		status=2; \
		if [ "$(SPLIT_ROUTE)" != open ]; then $(call split_checker_run,$$unit,$(SPLIT_SIZE)); status=$$?; fi; \
		if [ $$status -eq 2 ] && [ "$(SPLIT_ROUTE)" != checker ]; then $(call SPLIT_OPEN,$$unit); status=$$?; fi; \
		if [ $$status -eq 0 ]; then passed=$$((passed + 1)); else failed="$$failed $$unit"; fi; \
	done; \
	echo "split-equiv: $(SPLIT_SIZE) size$${failed:+, not proved:$$failed}"; \
	echo "$$passed passed, $$(echo $$failed | wc -w) failed"; \
	test -z "$$failed"

# Plant one difference per unit in a copy of the new side. Each run must end disproved, which shows
# that the miter compares the outputs and box pins.
split-equiv-probe:
	@mkdir -p $(SPLIT_BUILD)
	@passed=0; failed=""; \
	while IFS='|' read -r unit change; do \
		case "$$unit" in ''|'#'*) continue;; esac; \
		python3 formal/split_equiv/extract.py $$unit --build $(SPLIT_BUILD) > /dev/null || { failed="$$failed $$unit"; continue; }; \
		$(call SPLIT_OPEN,$$unit) --probe "$$change"; status=$$?; \
		if [ $$status -eq 1 ]; then passed=$$((passed + 1)); \
		else echo "split-equiv: probe of $$unit not disproved (exit $$status)"; failed="$$failed $$unit"; fi; \
	done < formal/split_equiv/probes.txt; \
	echo "$$passed passed, $$(echo $$failed | wc -w) failed"; \
	test -z "$$failed"

clean:
	rm -rf $(BUILD)

include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include dv/top/targets.mk
include dv/gate/gate.mk
