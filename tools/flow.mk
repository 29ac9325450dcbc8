# Tool commands for simulation, synthesis, equivalence and layout

SIM_VERSION_CMD := poppy --version
SYNTH_VERSION_CMD := gatesyn --version

# Run a testbench in the simulator: file list, top, seed, parameters, plusargs
define sim_run
poppy sim --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3) $(foreach p,$(4),-G $(p)) +seed=$(3) $(5)
endef

# Read the whole design and refuse latches, loops, undriven and multiply driven nets
define elab_run
gatesyn lint --top chl_top --rules chip --no-latches $(foreach p,$(2),-G $(p)) -f $(1)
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
