# =============================================================================
# config.mk : layout of one unit on ASAP7
# =============================================================================

# DESIGN_NAME and SYNTH_NETLIST_FILES come from the make call, and the
# settings of each unit are chosen here by its name.

export PLATFORM         = asap7
export DESIGN_NICKNAME  = $(DESIGN_NAME)

PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export SDC_FILE        = $(abspath $(PNR_CONFIG_DIR)../constraints.sdc)

# Ports are timed against virtual clocks that take the unit's own clock
# insertion delay, because in the top they face registers on the same tree
export BPDC_PORT_CLOCKS = virtual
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

# The macro placer keeps 2 um around each tile. The receive transport, the
# one unit that keeps the macro placer, routes with no violation at that
# halo.
export MACRO_PLACE_HALO = 2 2

# The macro placer packs register file tiles a few um apart, with pin edges
# facing each other or the back of the next tile. Their 212 pins, 0.144 um
# apart on M4, then cannot leave the tile and the router fails at the pin
# edge. These units have their macros placed in a ring at the core edge
# instead, with a channel free of rows beside every pin edge. The timer
# wheel joined them after the placer put an M5 track across the pins of
# one of its tiles, which left 290 violations there. The record store
# joined them when the placer packed its two free-list tiles beside the
# record array and left 281 to 486 violations at their pin edges, at halos
# of 2 to 8 um.
PNR_RING_UNITS = aligner tx_path ctrl crypto tx_transport timer_wheel record_store

ifneq ($(filter $(patsubst bpdc_%,%,$(DESIGN_NAME)),$(PNR_RING_UNITS)),)
export MACRO_PLACEMENT_TCL = $(abspath $(PNR_CONFIG_DIR)macro_place.tcl)
export MACRO_CHANNEL       = 8
export MACRO_ROWS_HALO_X   = $(MACRO_CHANNEL)
export MACRO_GAP           = 1
endif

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

# Repair and hold buffering added 8% to 33% to the synthesized cells of
# the units at 40%, which that utilization leaves room for
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

export HOLD_SLACK_MARGIN  ?= 20

# The units with many macros get a die whose edge holds all of them in one
# ring (see macro_place.tcl). The transmit transport's utilization was set
# for the 128 tiles of its earlier rings and still routes with the 16
# one-port macros of today's rings.
ifeq ($(DESIGN_NAME),bpdc_tx_path)
export CORE_UTILIZATION = 24
endif

# The transmit path's hold repair at a 20 ps margin left -46 ps at WC on an
# input port and -7 ps at BC inside a pointer synchronizer after routing,
# so its repair keeps 40 ps in hand.
ifeq ($(DESIGN_NAME),bpdc_tx_path)
export HOLD_SLACK_MARGIN = 40
endif
ifeq ($(DESIGN_NAME),bpdc_ctrl)
export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),bpdc_crypto)
export CORE_UTILIZATION = 28
endif
ifeq ($(DESIGN_NAME),bpdc_tx_transport)
export CORE_UTILIZATION = 8
endif
ifeq ($(DESIGN_NAME),bpdc_record_store)
export CORE_UTILIZATION = 22
endif

# -----------------------------------------------------------------------------
# Sign-off report
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(abspath $(PNR_CONFIG_DIR)signoff.tcl)
