# Coverage flow in Verilator

COV_UNITS ?= $(UNIT_DIRS)
# Leave out the top-level tests listed as known failures, whose runs end in an error
KNOWN_TOP_TESTS := $(patsubst sim-top-%,%,$(filter sim-top-%,$(shell grep -v '^\#' dv/known_failures.txt | cut -d' ' -f1)))
# Tests written for cover points that the others miss
COV_EXTRA_TESTS := memfault quarantine timeouts vetoes
COV_TOP_TESTS ?= $(filter-out $(KNOWN_TOP_TESTS),$(TOP_TESTS) $(filter-out $(TOP_TESTS),$(COV_EXTRA_TESTS)))
COV_SIMS := $(foreach u,$(COV_UNITS),$(BUILD)/vl/$(u)/sim) \
	$(if $(strip $(COV_TOP_TESTS)),$(BUILD)/vl/top/sim)

.PHONY: coverage coverage-build

# The models are those of make test, and a run that make test left on the same model and plusargs is not
# run again. A testbench that fails to build leaves no binary, and the report counts it as failed.
coverage:
	@echo "coverage: $(words $(COV_SIMS)) testbenches with line, branch and user coverage"
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s -k -j$(JOBS) coverage-build
	python3 dv/coverage/coverage.py --dir $(COV_DIR) --models $(BUILD)/vl --results $(BUILD)/logs \
		--seed $(SEED) --jobs $(JOBS) --run-flags "$(VL_RUN_FLAGS)" --units "$(COV_UNITS)" \
		--top-tests "$(COV_TOP_TESTS)" $(COV_REPORT_FLAGS)

coverage-build: $(COV_SIMS)
