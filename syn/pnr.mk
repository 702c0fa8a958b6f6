# =============================================================================
# pnr.mk : layout, equivalence and gate-level runs at the layout size
# =============================================================================

include tools/pnr.mk

PNR_OUT      = $(BUILD)/pnr
PNR_FILELIST := rtl/bpdc_layout.f
PNR_SOURCES  := rtl/bpdc_src.f
PNR_CONFIG   := syn/pnr/config.mk
PNR_SUMMARY  := syn/pnr/summary.py

# The top holds far more than 40,000 cells at the layout size, so every unit
# is laid out alone, smallest first
PNR_UNITS := out_builder time rx_parser rx_transport timer_wheel record_store tx_path ctrl \
             aligner tx_transport subst crypto

# Sizes of the layout build, and the ones that each unit takes from the top
PNR_SIZES := $(patsubst -G%,%,$(filter -G%,$(shell cat $(PNR_FILELIST))))

PNR_PARAMS_crypto       := NUM_STREAMS
PNR_PARAMS_rx_transport := NUM_STREAMS WINDOW
PNR_PARAMS_timer_wheel  := NUM_STREAMS
PNR_PARAMS_record_store := NUM_RECORDS
PNR_PARAMS_aligner      := NUM_STREAMS NUM_RECORDS
PNR_PARAMS_subst        := NUM_STREAMS NUM_PHASORS
PNR_PARAMS_tx_transport := WINDOW RETX_BYTES TX_ENTRIES
PNR_PARAMS_tx_path      := NUM_STREAMS
PNR_PARAMS_ctrl         := NUM_STREAMS WINDOW NUM_RECORDS NUM_PHASORS

pnr_unit_params = $(filter $(addsuffix =%,$(PNR_PARAMS_$(1))),$(PNR_SIZES))

PNR_CLOCKS             := clk_i
PNR_CLOCKS_rx_parser   := clk_core_i clk_mac_i
PNR_CLOCKS_time        := clk_core_i clk_mac_i
PNR_CLOCKS_tx_path     := clk_core_i clk_mac_i

pnr_unit_clocks = $(or $(PNR_CLOCKS_$(1)),$(PNR_CLOCKS))

.PHONY: pnr pnr-summary pnr-gate pnr-gate-sim pnr-gate-netlist pnr-synth-top

# -----------------------------------------------------------------------------
# One unit: synthesis, layout and the proof of the routed netlist
# -----------------------------------------------------------------------------

pnr-synth-unit-%:
	@echo "pnr synth bpdc_$*"
	@$(call pnr_synth,bpdc_$*,$(PNR_FILELIST),$(SYNTH_SDC) $(SYNTH_MARGIN),$(PNR_OUT)/$*/synth,$(SYNTH_DEFINES),$(call pnr_unit_params,$*))
	@$(call synth_summary,$(PNR_OUT)/$*/synth)

pnr-flow-unit-%:
	@echo "pnr layout bpdc_$*"
	@$(call pnr_flow,bpdc_$*,$(PNR_OUT)/$*/synth/netlist.v,$(PNR_OUT)/$*/flow,$(PNR_CONFIG),$(SYNTH_SDC))

pnr-equiv-unit-%:
	@echo "pnr equivalence bpdc_$*"
	@$(call pnr_equiv,bpdc_$*,$(PNR_SOURCES),$(SYNTH_DEFINES),$(call pnr_unit_params,$*),$(call pnr_flow_results,bpdc_$*,,$(PNR_OUT)/$*/flow)/6_final.v,$(PNR_OUT)/$*/synth/stages,$(call pnr_unit_clocks,$*),$(PNR_OUT)/$*/equiv)

# Each step runs even where the one before it failed its figures, and the
# summary judges them all
pnr-unit-%:
	@rm -rf $(PNR_OUT)/$*
	@$(MAKE) --no-print-directory pnr-synth-unit-$* \
	  && { $(MAKE) --no-print-directory pnr-flow-unit-$*; \
	       $(MAKE) --no-print-directory pnr-equiv-unit-$*; true; }
	@$(PYTHON) $(PNR_SUMMARY) $(PNR_OUT) $*

pnr-summary:
	@$(PYTHON) $(PNR_SUMMARY) $(PNR_OUT) $(PNR_UNITS)

# -----------------------------------------------------------------------------
# Every unit and the gate-level run of the whole top
# -----------------------------------------------------------------------------

# One after another by default, or side by side under make -j, each with its
# output held until it ends
pnr:
	@status=0; \
	$(MAKE) --no-print-directory --output-sync=recurse -k \
	  $(addprefix pnr-unit-,$(PNR_UNITS)) pnr-gate || status=1; \
	$(PYTHON) $(PNR_SUMMARY) $(PNR_OUT) $(PNR_UNITS) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Gate level: the whole top at the layout size
# -----------------------------------------------------------------------------

PNR_GATE_OUT   = $(PNR_OUT)/top
PNR_GATE_TESTS ?= bringup reset_core reset_mac settled_frames
PNR_GATE_SEED  ?= 1
PNR_GATE_PARAMS := $(addprefix -G,$(PNR_SIZES))

pnr-synth-top:
	@echo "pnr synth bpdc_top"
	@$(call pnr_synth,bpdc_top,$(PNR_FILELIST),$(SYNTH_SDC) $(SYNTH_MARGIN),$(PNR_GATE_OUT)/synth,$(SYNTH_DEFINES),)
	@$(call synth_summary,$(PNR_GATE_OUT)/synth)

# A run passes when the test ends with its pass line and every control
# output was known on every clock edge from the first reset on
PNR_GATE_DEFINES := $(addprefix +define+BPDC_GATE_,$(PNR_SIZES))
PNR_GATE_SOURCES  = --timescale 1ps/1ps -Irtl/common $(PNR_GATE_DEFINES) rtl/pkg/bpdc_pkg.sv \
                    $(PNR_GATE_OUT)/sim/netlist.v dv/tb/gate/bpdc_macro_models.sv \
                    dv/tb/gate/bpdc_top_gate.sv dv/tb/bpdc_tb.sv dv/tb/bpdc_bridge.c

pnr-gate:
	@$(MAKE) --no-print-directory pnr-synth-top && $(MAKE) --no-print-directory pnr-gate-sim

# Every case runs, and the summary counts them
pnr-gate-sim: pnr-gate-netlist
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-gate-sim-,$(PNR_GATE_TESTS)) || status=1; \
	passed=$$(grep -l '^gate: 1 passed, 0 failed$$' \
	  $(addprefix $(PNR_GATE_OUT)/sim/gate-,$(addsuffix .result,$(PNR_GATE_TESTS))) 2>/dev/null \
	  | wc -l); \
	echo "gate: $$passed passed, $$(( $(words $(PNR_GATE_TESTS)) - passed )) failed"; \
	exit $$status

pnr-gate-netlist:
	@mkdir -p $(PNR_GATE_OUT)/sim
	@sed 's/^module bpdc_top\b/module bpdc_top_netlist/' $(PNR_GATE_OUT)/synth/netlist.v \
	  > $(PNR_GATE_OUT)/sim/netlist.v
	@grep -q '^module bpdc_top_netlist' $(PNR_GATE_OUT)/sim/netlist.v \
	  || { echo "gate: no bpdc_top in the netlist"; exit 1; }

pnr-gate-sim-%:
	@echo "pnr gate $*"
	@rm -f $(PNR_GATE_OUT)/sim/gate-$*.result
	@start=$$(date +%s); \
	$(call pnr_gate_sim,$(PNR_GATE_SOURCES) $(addprefix -G,$(PNR_SIZES)) \
	  $(call TOP_PLUSARGS,$*,$(PNR_GATE_OUT)/sim),bpdc_tb,$(PNR_GATE_SEED)) \
	  > $(PNR_GATE_OUT)/sim/gate-$*.log 2>&1; status=$$?; \
	echo "exit $$status seconds $$(( $$(date +%s) - start ))" >> $(PNR_GATE_OUT)/sim/gate-$*.log
	@tail -n 4 $(PNR_GATE_OUT)/sim/gate-$*.log
	@log=$(PNR_GATE_OUT)/sim/gate-$*.log; \
	grep -q '^exit 0 ' $$log \
	  && grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $$log \
	  && grep -Eq '^gate: control outputs checked on [0-9]+ core edges \([1-9][0-9]* out of reset\) and [1-9][0-9]* MAC edges, 0 unknown$$' $$log \
	  && echo "gate: 1 passed, 0 failed" | tee $(PNR_GATE_OUT)/sim/gate-$*.result \
	  || { echo "gate: 0 passed, 1 failed" | tee $(PNR_GATE_OUT)/sim/gate-$*.result; exit 1; }
