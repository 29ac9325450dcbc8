# Tool commands for simulation, synthesis, equivalence and layout

SIM_VERSION_CMD := poppy --version
SYNTH_VERSION_CMD := gatesyn --version

# Run a testbench in the simulator: file list, top, seed, parameters, plusargs. A run that fails
# stops at its 200th error, so that a failing assertion does not run on to the cycle watchdog.
define sim_run
poppy sim --timescale 1ns/1ps --stop-after-errors 200 -f $(1) --top $(2) --seed $(3) $(foreach p,$(4),-G $(p)) +seed=$(3) $(5)
endef

# Read the whole design and refuse latches, loops, undriven and multiply driven nets, then
# refuse reads past the end of an array and any log line the check does not know.
# $(1) source list, $(2) parameters, $(3) run name
define elab_run
@mkdir -p $(BUILD)/elab
gatesyn lint --top chl_top --rules chip --no-latches $(foreach p,$(2),-G $(p)) -f $(1) \
	> $(BUILD)/elab/$(3).log 2>&1; status=$$?; cat $(BUILD)/elab/$(3).log; \
	python3 tools/check_elab_log.py --status $$status $(BUILD)/elab/$(3).log
endef

# Synthesize to the IHP standard cells and SRAM macros
define synth_run
gatesyn tools/synth.tcl $(1) $(2) $(3)
endef

# Prove a netlist equal to its RTL
define eq_run
eqcheck --config $(1)
endef

# Place and route with the stock flow scripts
LAYOUT_EXE := /usr/local/bin/laypnr

# Run the gate-level testbench on a netlist from an unknown state, with the kit's cell models
# and no timing: $(1) testbench list, $(2) netlist, $(3) cell models, $(4) seed, $(5) plusargs
define gate_sim_run
poppy sim --timescale 1ns/1ps -nospecify --threads $(GATE_THREADS) -f $(1) $(2) \
	$(foreach cells,$(3),-v $(cells)) --top tb_chl_gate --seed $(4) +seed=$(4) $(5)
endef
