# Gate-level simulation of the synthesized top, outside CI

GATE_NETLIST ?= $(BUILD)/syn/full/chl_top.v
GATE_CELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_CELLS := $(GATE_CELL_DIR)/sg13g2_udp.v $(GATE_CELL_DIR)/sg13g2_stdcell.v
GATE_THREADS ?= 2
GATE_SPECTRA ?= 64
GATE_LOGS := $(BUILD)/gate
GATE_PLUSARGS ?=

.PHONY: gate-test gate-xreset

# Synthesize the full-size top when no netlist is there
$(BUILD)/syn/full/chl_top.v:
	$(MAKE) --no-print-directory synth

# Register defaults and access, table load and a short stream on the netlist
gate-test: $(GATE_NETLIST)
	@mkdir -p $(GATE_LOGS)
	@echo "gate: register and stream test on $(GATE_NETLIST), $(GATE_SPECTRA) spectra"
	set -o pipefail; $(call gate_sim_run,dv/gate/files.f,$(GATE_NETLIST),$(GATE_CELLS),$(SEED),+test=regs +spectra=$(GATE_SPECTRA) $(GATE_PLUSARGS)) \
		| tee $(GATE_LOGS)/regs.log

# Every control output known after reset from an unknown state
gate-xreset: $(GATE_NETLIST)
	@mkdir -p $(GATE_LOGS)
	@echo "gate: outputs after reset from an unknown state, $(GATE_NETLIST)"
	set -o pipefail; $(call gate_sim_run,dv/gate/files.f,$(GATE_NETLIST),$(GATE_CELLS),$(SEED),+test=xreset $(GATE_PLUSARGS)) \
		| tee $(GATE_LOGS)/xreset.log
