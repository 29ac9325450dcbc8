# Chilwa-SPS layout settings for the OpenROAD flow scripts, IHP SG13G2
#
# The caller sets DESIGN_NAME (the unit, or its wrapper in syn/unit), SYNTH_NETLIST_FILES (the
# synthesized netlist) and CHL_ROOT.

export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= chl_out
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export CHL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(CHL_ROOT)/syn/chl_top.sdc

# Time at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners
export CORNERS = slow fast
export SETUP_SLACK_MARGIN = 0.1
export TNS_END_PERCENT = 100

# Repair hold to 0.5 ns so that 0.2 ns remain after routing. Hold repair runs on
# estimated wires, and the extracted routes of the final report took up to 0.24 ns
# of that margin (stage 2, repaired to 0.4 ns, ended at 0.18 ns).
export HOLD_SLACK_MARGIN = 0.5

# Repair stage 2 and the boxcar search to 0.7 ns. Routing took 0.30 and 0.41 ns from
# their input-port paths at 0.5 ns (stage 2 ended at 0.1995 ns, the boxcar search at 0.09 ns).
ifneq ($(filter chl_sb2 chl_sb2_unit chl_bxs chl_bxs_unit,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN = 0.7
endif

# Keep hold repair on after the clock tree and after global routing
export SKIP_INCREMENTAL_REPAIR = 0
export SKIP_CTS_REPAIR_TIMING = 0
export POST_CTS_TCL = $(CHL_ROOT)/syn/cts_hold.tcl

# Report setup and hold of each corner after routing
export POST_FINAL_REPORT_TCL = $(CHL_ROOT)/syn/corner_report.tcl

# Floorplan. The power ring needs a core of at least 100 um, 20 um inside the die.
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 20
export PLACE_DENSITY ?= 0.60

# Fill with fill cells only, because the decap cells break rule M1.b
export USE_FILL = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# SRAM macros instantiated by the netlist
SRAM_KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $(SYNTH_NETLIST_FILES) 2>/dev/null))
ifneq ($(SRAM_MACROS),)
export ADDITIONAL_LEFS += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lef/$(macro).lef)
export ADDITIONAL_GDS += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_KIT)/lib/$(macro)_typ_1p20V_25C.lib)
export PDN_TCL = $(CHL_ROOT)/syn/pdn.tcl
export MACRO_PLACE_HALO ?= 20 20
export CORE_UTILIZATION = 30
endif
