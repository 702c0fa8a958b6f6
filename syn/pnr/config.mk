# =============================================================================
# config.mk : layout of one unit on ASAP7
# =============================================================================

# DESIGN_NAME, SYNTH_NETLIST_FILES and CORE_UTILIZATION come from the make
# call, so every unit runs from this one file.

export PLATFORM         = asap7
export DESIGN_NICKNAME  = $(DESIGN_NAME)

PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export SDC_FILE        = $(abspath $(PNR_CONFIG_DIR)../constraints.sdc)
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

PNR_LIB_DIR  = $(PLATFORM_DIR)/lib/NLDM
PNR_MACROS   = $(sort $(basename $(notdir $(wildcard $(PNR_LIB_DIR)/fakeram7_*.lib \
                                                      $(PNR_LIB_DIR)/fakeregfile_*.lib))))

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PNR_LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

export MACRO_PLACE_HALO ?= 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# The macros have one Liberty file, read at both corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan, placement and routing
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

export HOLD_SLACK_MARGIN  ?= 20

# -----------------------------------------------------------------------------
# Sign-off report
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(abspath $(PNR_CONFIG_DIR)signoff.tcl)
