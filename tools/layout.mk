# Synthesis, layout and equivalence targets

SYN_BUILD := $(BUILD)/syn
SYN_SRAM_SOURCES := rtl/chl_sram_pkg.sv rtl/chl_sram_2p_tile.sv rtl/chl_sram_1p_tile.sv \
	rtl/chl_sram_2p_array.sv rtl/chl_sram_1p_array.sv
SYN_SCRIPT := tools/synth.tcl
SYN_THREADS ?= $(shell nproc)
SYN_FULL_PARAMS := NUM_CHANNELS=1024 NUM_COARSE=64
SYN_REDUCED_PARAMS := NUM_CHANNELS=256 NUM_COARSE=8
UNIT ?= out
# A unit can be synthesized at other parameters into a run folder of its own, for example
# SYN_UNIT_PARAMS=NUM_COARSE=8 SYN_UNIT_RUN=unit_bxs_reduced
SYN_UNIT_PARAMS ?=
SYN_UNIT_RUN ?= unit_$(UNIT)
# A unit with table read ports is synthesized inside its wrapper in syn/unit, which builds each
# interface at the widths that chl_top gives it, because an interface port of a synthesis top
# takes the interface's default parameters. $(1) unit
SYN_WRAPPER_DIR := syn/unit
syn_unit_wrapper = $(wildcard $(SYN_WRAPPER_DIR)/chl_$(1)_unit.sv)
syn_unit_top = $(if $(call syn_unit_wrapper,$(1)),chl_$(1)_unit,chl_$(1))
EQUIV_BUDGET_S ?= 1800
EQUIV_THREADS ?= 2
# Paths from an input port to an output port that a synthesis run of the top may hold
SYN_PORT_PATHS := syn/port_paths_allowed.txt

# Keep the design sources of a list, drop the testbench and checkers, and add the macro tiling
# and any further sources. $(1) source list, $(2) output list, $(3) further sources
define syn_file_list
	@mkdir -p $(dir $(2))
	@grep -v -e '^dv/' -e '^rtl/chk/' -e '^rtl/sram/' -e '^-f rtl/sram/' -e '^ *$$' -e '^//' $(1) \
		| awk '!seen[$$0]++' > $(2).tmp
	@for source in $(SYN_SRAM_SOURCES) $(3); do \
		grep -qx "$$source" $(2).tmp || echo "$$source" >> $(2).tmp; done
	@awk '/_pkg\.sv$$/ {print; next} {rest[++count] = $$0} END {for (line = 1; line <= count; line++) print rest[line]}' \
		$(2).tmp > $(2)
	@rm -f $(2).tmp
endef

# Synthesize: $(1) top, $(2) source list, $(3) run name, $(4) parameters, $(5) further sources
define syn_run
	$(call syn_file_list,$(2),$(SYN_BUILD)/$(3)/files.f,$(5))
	@echo "synth: $(1) into $(SYN_BUILD)/$(3)"
	SYNTH_THREADS=$(SYN_THREADS) gatesyn --run-record $(SYN_BUILD)/$(3)/run.json $(SYN_SCRIPT) \
		$(1) $(SYN_BUILD)/$(3)/files.f $(SYN_BUILD)/$(3) $(4) > $(SYN_BUILD)/$(3)/synth.log 2>&1 \
		|| (tail -30 $(SYN_BUILD)/$(3)/synth.log; exit 1)
	@grep -h -e 'FLOW-040' -e 'FLOW-042' -e 'FLOW-046' $(SYN_BUILD)/$(3)/synth.log || true
	@cat $(SYN_BUILD)/$(3)/wns.rpt
	$(if $(filter chl_top,$(1)),python3 tools/check_synth.py $(SYN_BUILD)/$(3) $(SYN_PORT_PATHS))
endef

.PHONY: synth synth-reduced synth-unit pnr equiv equiv-run

synth:
	$(call syn_run,chl_top,$(RTL_LIST),full,$(SYN_FULL_PARAMS))

synth-reduced:
	$(call syn_run,chl_top,$(RTL_LIST),reduced,$(SYN_REDUCED_PARAMS))

synth-unit:
	$(call syn_run,$(call syn_unit_top,$(UNIT)),dv/$(UNIT)/files.f,$(SYN_UNIT_RUN),$(SYN_UNIT_PARAMS),$(call syn_unit_wrapper,$(UNIT)))

# ---------------------------------------------------------------- layout
# The stock flow scripts run with the router executable, and the synthesized netlist stands in
# for the flow's own synthesis. Each unit is laid out at full size from one configuration.
PNR_UNITS ?= ingest norm ctt tier mem sb1 sb2 bxs clu out csr seq
PNR_CORES ?= $(shell nproc)

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$*
	@mkdir -p $(abspath $(SYN_BUILD)/pnr_$*)
	@echo "pnr: $(call syn_unit_top,$*), slow and fast corners, in $(SYN_BUILD)/pnr_$*"
	$(MAKE) --no-print-directory -C $(abspath $(SYN_BUILD)/pnr_$*) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath syn/config.mk) CHL_ROOT=$(CURDIR) \
		WORK_HOME=$(abspath $(SYN_BUILD)/pnr_$*) FLOW_VARIANT=base \
		DESIGN_NAME=$(call syn_unit_top,$*) \
		SYNTH_NETLIST_FILES=$(abspath $(SYN_BUILD)/unit_$*/$(call syn_unit_top,$*).v) \
		OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) finish \
		> $(SYN_BUILD)/pnr_$*/flow.log 2>&1 || (tail -40 $(SYN_BUILD)/pnr_$*/flow.log; exit 1)
	python3 syn/check_layout.py $(SYN_BUILD)/pnr_$* $(call syn_unit_top,$*)

# ---------------------------------------------------------------- equivalence
# Prove a netlist equal to its RTL: EQ_RUN names the synthesis run (full, reduced, unit_out ..),
# EQ_NETLIST is synth for the synthesized netlist or routed for the one from layout. Without
# EQ_RUN every unit of PNR_UNITS is proved. EQ_UNSET can be set to chosen_after_reset for a unit
# whose table arrays have no reset.
#
# A routed netlist is proved in two jobs, and both must pass. The first proves the synthesized
# netlist against the reference, guided by the stages of its own run. The second proves the
# routed netlist against the synthesized one register by register, since layout keeps the
# registers under their names, drops only some that nothing reads, and otherwise adds buffers,
# delay and tie cells and resizes cells. A single job from the reference to the routed netlist
# is not used, because the stages of synthesis leave points of the routed netlist open, and the
# search for a register relation that follows ran out of time on chl_sb2.
EQ_NETLIST ?= routed
EQ_UNSET ?= fixed
comma := ,
empty :=
space := $(empty) $(empty)
EQ_TOP = $(if $(filter unit_%,$(EQ_RUN)),$(call syn_unit_top,$(patsubst unit_%,%,$(EQ_RUN))),chl_top)
EQ_DIR = $(SYN_BUILD)/$(EQ_RUN)/eq
EQ_LAYOUT_DIR = $(SYN_BUILD)/$(EQ_RUN)/eq_layout
EQ_SYNTH = $(SYN_BUILD)/$(EQ_RUN)/$(EQ_TOP).v
EQ_ROUTED = $(SYN_BUILD)/pnr_$(patsubst unit_%,%,$(EQ_RUN))/results/ihp-sg13g2/$(EQ_TOP)/base/6_final.v
EQ_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref
EQ_MACROS = $(sort $(shell grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $(EQ_SYNTH) 2>/dev/null))
EQ_LIBS = $(EQ_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
	$(foreach macro,$(EQ_MACROS),$(EQ_KIT)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
EQ_LIB_LIST = [$(subst $(space),$(comma)$(space),$(strip $(foreach lib,$(EQ_LIBS),'$(lib)')))]

# Run the job of a folder, keep its exit status and print its verdict and wall time.
# $(1) folder, $(2) what the job proves
define eq_job
	@echo "equiv: $(2) in $(1)"
	@cd $(1) && start=$$(date +%s); eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
		echo $$status > status; grep -h "Verdict" run.log || echo "equiv: no verdict in $(1)/run.log"; \
		echo "equiv: exit $$status after $$(( $$(date +%s) - start )) s"
endef

ifeq ($(origin EQ_RUN),undefined)
equiv:
	@passed=0; failed=""; \
	for unit in $(PNR_UNITS); do \
		if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-run EQ_RUN=unit_$$unit; \
		then passed=$$((passed + 1)); else failed="$$failed $$unit"; fi; \
	done; \
	echo "equiv: $$passed passed, $$(echo $$failed | wc -w) failed$${failed:+:$$failed}"; \
	test -z "$$failed"
else
equiv: equiv-run
endif

equiv-run:
	@test -f $(EQ_DIR)/in/$(EQ_TOP).ref.v || (echo "equiv: no synthesis run $(EQ_RUN)"; exit 1)
	@test -f $(EQ_SYNTH) || (echo "equiv: no synthesized netlist $(EQ_SYNTH)"; exit 1)
	@if [ "$(EQ_NETLIST)" = routed ]; then \
		test -f $(EQ_ROUTED) || (echo "equiv: no routed netlist $(EQ_ROUTED)"; exit 1); \
	elif [ "$(EQ_NETLIST)" != synth ]; then \
		echo "equiv: EQ_NETLIST is synth or routed, not $(EQ_NETLIST)"; exit 1; \
	fi
	@rm -rf $(EQ_LAYOUT_DIR) $(EQ_DIR)/status
	@cp $(EQ_SYNTH) $(EQ_DIR)/in/candidate.v
	@printf '%s\n' \
		"input_paths:" \
		"  - ['in/$(EQ_TOP).ref.v', 'in/$(EQ_TOP).ref.v.boxes']" \
		"  - ['in/candidate.v', 'in/$(EQ_TOP).ref.v.boxes']" \
		"verilog_design1_top: $(EQ_TOP)" \
		"verilog_design2_top: $(EQ_TOP)" \
		"liberty_files: $(EQ_LIB_LIST)" \
		"mode: replace" \
		"golden_x: free" \
		"coarse_cells: true" \
		"clock: [clk]" \
		"reset: {rst_n: 0}" \
		"reset_cycles: 2" \
		"unset_registers: $(EQ_UNSET)" \
		"hints: ['in/stages']" \
		"budget_wall_s: $(EQUIV_BUDGET_S)" \
		"threads: $(EQUIV_THREADS)" \
		"report_json: report.json" \
		"log_file: eqcheck.log" > $(EQ_DIR)/job.yaml
	$(call eq_job,$(EQ_DIR),synthesized netlist of $(EQ_TOP) against its RTL)
ifeq ($(EQ_NETLIST),routed)
	@mkdir -p $(EQ_LAYOUT_DIR)/in
	@cp $(EQ_SYNTH) $(EQ_LAYOUT_DIR)/in/synthesized.v
	@cp $(EQ_ROUTED) $(EQ_LAYOUT_DIR)/in/routed.v
	@cp $(EQ_DIR)/in/$(EQ_TOP).ref.v.boxes $(EQ_LAYOUT_DIR)/in/boxes
	@printf '%s\n' \
		"input_paths:" \
		"  - ['in/synthesized.v', 'in/boxes']" \
		"  - ['in/routed.v', 'in/boxes']" \
		"verilog_design1_top: $(EQ_TOP)" \
		"verilog_design2_top: $(EQ_TOP)" \
		"liberty_files: $(EQ_LIB_LIST)" \
		"mode: strict" \
		"registers: paired" \
		"clock: [clk]" \
		"budget_wall_s: $(EQUIV_BUDGET_S)" \
		"threads: $(EQUIV_THREADS)" \
		"report_json: report.json" \
		"log_file: eqcheck.log" > $(EQ_LAYOUT_DIR)/job.yaml
	$(call eq_job,$(EQ_LAYOUT_DIR),routed netlist of $(EQ_TOP) against the synthesized one)
endif
	@for folder in $(EQ_DIR) $(if $(filter routed,$(EQ_NETLIST)),$(EQ_LAYOUT_DIR)); do \
		test "$$(cat $$folder/status 2>/dev/null)" = 0 || { echo "equiv: FAIL $(EQ_TOP), $$folder"; exit 1; }; \
	done; echo "equiv: PASS $(EQ_TOP), $(if $(filter routed,$(EQ_NETLIST)),routed,synthesized) netlist equal to its RTL"
