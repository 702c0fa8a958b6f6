# =============================================================================
# synth.mk : synthesis of the top and of single units
# =============================================================================

include tools/synth.mk

# The ASAP7 libraries, LEF files and cell models come from the platform folder
# of the flow, so these targets stop here when FLOW_HOME does not name it
FLOW_GOALS := $(filter-out pnr-summary,$(filter synth synth-% pnr pnr-% mutant-netlist-%,$(MAKECMDGOALS)))
ifneq ($(FLOW_GOALS),)
ifneq ($(words $(wildcard $(FLOW_HOME)/Makefile $(FLOW_HOME)/platforms/asap7/lib)),2)
$(error $(FLOW_GOALS): FLOW_HOME must name the flow folder of OpenROAD-flow-scripts, which holds Makefile and platforms/asap7)
endif
endif

SYNTH_OUT      = $(BUILD)/syn
SYNTH_SDC     := syn/constraints.sdc
SYNTH_MARGIN  := syn/synth_margin.sdc
SYNTH_PLACE   := syn/place_check.tcl
SYNTH_FILELIST ?= rtl/bpdc_default.f
SYNTH_DEFINES := BPDC_MACROS BPDC_NO_SVA

# Core utilization of the placement check. The transmit transport is set low
# because its 1,348 ports need a longer die edge than its cells give.
PLACE_UTIL                            ?= 40
synth-place-unit-tx_transport: PLACE_UTIL = 15

SYNTH_UNITS := rx_parser time crypto rx_transport timer_wheel record_store aligner subst \
               out_builder tx_transport tx_path ctrl

.PHONY: synth synth-place synth-units synth-place-units

# -----------------------------------------------------------------------------
# Whole top at the default (largest) sizes
# -----------------------------------------------------------------------------

synth:
	@echo "synth bpdc_top"
	@$(call synth_run,bpdc_top,$(SYNTH_FILELIST),$(SYNTH_SDC) $(SYNTH_MARGIN),$(SYNTH_OUT)/bpdc_top,$(SYNTH_DEFINES),)
	@$(call synth_summary,$(SYNTH_OUT)/bpdc_top)

synth-place: synth
	@$(call place_run,bpdc_top,$(SYNTH_PLACE),$(SYNTH_SDC),$(SYNTH_OUT)/bpdc_top,$(PLACE_UTIL))
	@$(call place_summary,$(SYNTH_OUT)/bpdc_top)

# -----------------------------------------------------------------------------
# One unit at its default parameters, named without the prefix
# -----------------------------------------------------------------------------

synth-unit-%:
	@echo "synth bpdc_$*"
	@$(call synth_run,bpdc_$*,$(SYNTH_FILELIST),$(SYNTH_SDC) $(SYNTH_MARGIN),$(SYNTH_OUT)/bpdc_$*,$(SYNTH_DEFINES),)
	@$(call synth_summary,$(SYNTH_OUT)/bpdc_$*)

synth-place-unit-%: synth-unit-%
	@$(call place_run,bpdc_$*,$(SYNTH_PLACE),$(SYNTH_SDC),$(SYNTH_OUT)/bpdc_$*,$(PLACE_UTIL))
	@$(call place_summary,$(SYNTH_OUT)/bpdc_$*)

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-place-units: $(addprefix synth-place-unit-,$(SYNTH_UNITS))
