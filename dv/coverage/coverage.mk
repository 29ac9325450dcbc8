# Coverage flow in Verilator

COV_DIR := $(BUILD)/coverage
COV_UNITS ?= $(UNIT_DIRS)
# Leave out the top-level tests listed as known failures, whose runs end in an error
KNOWN_TOP_TESTS := $(patsubst sim-top-%,%,$(filter sim-top-%,$(shell grep -v '^\#' dv/known_failures.txt | cut -d' ' -f1)))
# Tests written for cover points that the others miss
COV_EXTRA_TESTS := memfault quarantine timeouts vetoes
COV_TOP_TESTS ?= $(filter-out $(KNOWN_TOP_TESTS),$(TOP_TESTS) $(filter-out $(TOP_TESTS),$(COV_EXTRA_TESTS)))
COV_FLAGS := --coverage-line --coverage-user
COV_SIMS := $(foreach u,$(COV_UNITS),$(COV_DIR)/vl/$(u)/sim) \
	$(if $(strip $(COV_TOP_TESTS)),$(COV_DIR)/vl/top/sim)

.PHONY: coverage coverage-build

# A testbench that fails to build leaves no binary, and the report counts it as failed
coverage:
	@echo "coverage: building $(words $(COV_SIMS)) testbenches with line, branch and user coverage"
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s -k -j$(JOBS) coverage-build
	python3 dv/coverage/coverage.py --dir $(COV_DIR) --seed $(SEED) --jobs $(JOBS) \
		--run-flags "$(VL_RUN_FLAGS)" --units "$(COV_UNITS)" --top-tests "$(COV_TOP_TESTS)" \
		$(COV_REPORT_FLAGS)

coverage-build: $(COV_SIMS)

$(COV_DIR)/vl/top/sim: $(HDL_SOURCES)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(VL_FLAGS) $(COV_FLAGS) -f $(SIM_LIST) -f $(TOP_TB_LIST) --top-module tb \
		$(foreach p,$(SIZE),-G$(p)) -Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 \
		|| (tail -40 $(@D)/build.log; exit 1)

$(COV_DIR)/vl/%/sim: dv/%/files.f $(HDL_SOURCES)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(VL_FLAGS) $(COV_FLAGS) -f dv/$*/files.f --top-module $(call UNIT_TOP,$*) \
		-Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
