# Reduced survey build layout

PNR_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
PNR_BUILD ?= $(PNR_ROOT)/build/pnr

export PLATFORM = asap7
export DESIGN_NAME = kg_b1c_survey
export DESIGN_NICKNAME = kg_b1c_pnr

# Netlist from synthesis, and the layout constraints
export SYNTH_NETLIST_FILES = $(PNR_BUILD)/synth/kg_b1c_survey.v
export SDC_FILE = $(PNR_ROOT)/syn/kg_b1c_pnr.sdc

# Keep the units of synthesis as modules, so that each can be proved alone
export OPENROAD_HIERARCHICAL = 1

# SRAM macros of the design
PNR_MACROS := $(basename $(notdir $(shell cat $(PNR_ROOT)/rtl/kg_macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Slow and fast corners
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Place without timing, because timing-driven global placement leaves unit ports unconnected in the
# hierarchical netlist, and the unit-by-unit proof refuses that netlist
export GPL_TIMING_DRIVEN = 0

# Floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Keep repair_timing from removing cells, because it removed cells that drive only unit inputs that
# are unused inside the unit, and the proof refuses the undriven unit pins that this leaves
export SKIP_BUFFER_REMOVAL = 1

# Repair hold with a margin, because the fast corner missed by 2.2 ps at SRAM write data pins without one
export HOLD_SLACK_MARGIN = 20

# Macro placement
export MACRO_PLACE_HALO = 4 4

# The platform has no GDS for the SRAM models, so their cells stay empty in the merged GDS
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*

# Report slack per corner and routing results after the final extraction
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl
