# =============================================================================
# pnr.mk : make functions of the layout, equivalence and gate-level runs
# =============================================================================

LAYPNR_EXE     ?= $(shell command -v $(LAYPNR))
PNR_CORES      ?= 4
PNR_SYNTH_JOBS ?= 3
PNR_EQUIV_WALL ?= 3600
PNR_SIM_THREADS ?= 2

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

ASAP7_VERILOG_DIR ?= $(ASAP7_DIR)/verilog/stdcell

# Cell models of the kit for the gate-level run, without timing checks
PNR_CELL_MODELS := $(sort $(wildcard $(ASAP7_VERILOG_DIR)/*RVT*.v)) $(ASAP7_VERILOG_DIR)/empty.v

pnr_lib_args = $(foreach lib,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib))

# $(call pnr_quoted,WORDS): 'a', 'b' for the job file
comma := ,
pnr_quoted = $(subst ' ','$(comma) ',$(patsubst %,'%',$(1)))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# $(call pnr_synth,TOP,FILELIST,SDC,OUTDIR,DEFINES,PARAMS)
# As synth_run, with the inner stages kept in OUTDIR/stages for the proof.
pnr_synth = mkdir -p $(4) && $(GATESYN) $(SYNTH_TCL) \
  top=$(1) flist=$(2) "sdc=$(3)" out=$(4) "defines=$(5)" "params=$(6)" \
  "libs=$(SYNTH_LIBS)" "macro_libs=$(SYNTH_MACRO_LIBS)" \
  "dont_use=$(SYNTH_DONT_USE)" threads=$(PNR_SYNTH_JOBS) stages=$(4)/stages \
  > $(4)/synth.log 2>&1 || { tail -n 40 $(4)/synth.log; exit 1; }; \
  sed -n 's/^cells \([0-9]*\)$$/cells \1/p' $(4)/results.rpt > $(4)/cells.txt; \
  grep -q '^cells [0-9]' $(4)/cells.txt || { echo "no cell count in $(4)/results.rpt"; exit 1; }

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

# $(call pnr_flow,TOP,NETLIST,WORKDIR,CONFIG,SDC)
# The stock flow from the synthesized netlist. Its synthesis step only copies
# the netlist, and -o keeps make from running it again on a later call.
# pnr_clocks.tcl runs before the clock tree and every step after it, so the
# virtual port clocks of the SDC follow the unit's own tree.
PNR_CLOCK_HOOK := $(abspath tools/pnr_clocks.tcl)
PNR_CLOCK_STEPS := CTS GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT
pnr_clock_hooks = $(foreach step,$(PNR_CLOCK_STEPS),PRE_$(step)_TCL=$(PNR_CLOCK_HOOK))
pnr_flow_results = $(3)/results/asap7/$(1)/base
pnr_flow = mkdir -p $(call pnr_flow_results,$(1),$(2),$(3)) \
  && cp $(2) $(call pnr_flow_results,$(1),$(2),$(3))/1_2_yosys.v \
  && cp $(5) $(call pnr_flow_results,$(1),$(2),$(3))/1_2_yosys.sdc \
  && start=$$(date +%s) \
  && { MAKEFLAGS= MAKELEVEL= $(pnr_clock_hooks) $(MAKE) --no-print-directory -C $(3) -f $(FLOW_HOME)/Makefile \
       DESIGN_CONFIG=$(abspath $(4)) DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(2) \
       WORK_HOME=$(3) OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) \
       -o $(call pnr_flow_results,$(1),$(2),$(3))/1_2_yosys.v \
       -o $(call pnr_flow_results,$(1),$(2),$(3))/1_2_yosys.sdc \
       > $(3)/flow.log 2>&1; status=$$?; } \
  ; echo "seconds $$(( $$(date +%s) - start ))" > $(3)/flow.time \
  ; [ $$status -eq 0 ] || { tail -n 30 $(3)/flow.log; exit 1; }

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------

# $(call pnr_equiv,TOP,FILELIST,DEFINES,PARAMS,NETLIST,STAGES,CLOCKS,DIR)
# The checker refuses inputs in its working folder, so they go to DIR/in.
# The reference holds x where the RTL leaves a value free, so an x may take
# any value. With two clocks the pulse guard is off and the crossings are
# left to the synchronizers' own checks. The exit code lands in
# DIR/equiv.status, and only 0 passes.
pnr_equiv = rm -rf $(8) && mkdir -p $(8)/in \
  && $(GATESYN) ref --top $(1) $(pnr_lib_args) $(addprefix -D,$(3)) $(addprefix -G,$(4)) \
       -f $(2) -o $(8)/in/ref.v --findings $(8)/in/findings.txt > $(8)/ref.log 2>&1 \
  && cp $(5) $(8)/in/net.v && cp -r $(6) $(8)/in/stages \
  && { echo "input_paths:"; \
       echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
       echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
       echo "verilog_design1_top: '$(1)'"; \
       echo "verilog_design2_top: '$(1)'"; \
       echo "liberty_files: [$(call pnr_quoted,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS))]"; \
       echo "mode: replace"; \
       echo "golden_x: dont_care"; \
       echo "coarse_cells: true"; \
       echo "clock: [$(call pnr_quoted,$(7))]"; \
       $(if $(word 2,$(7)),echo "control_rule: off";) \
       echo "hints: ['in/stages']"; \
       echo "threads: $(PNR_SYNTH_JOBS)"; \
       echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
       echo "report_json: report.json"; } > $(8)/job.yaml \
  && start=$$(date +%s) \
  && { cd $(8) && $(EQCHECK) --config job.yaml > equiv.log 2>&1; echo "exit $$?" > equiv.status; } \
  ; echo "seconds $$(( $$(date +%s) - start ))" >> $(8)/equiv.status \
  ; tail -n 1 $(8)/equiv.log

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------

# $(call pnr_gate_sim,SOURCES,TOP,SEED): a netlist from X with the kit's cell
# models and no timing checks
pnr_gate_sim = $(POPPY) sim $(1) $(PNR_CELL_MODELS) -nospecify --threads $(PNR_SIM_THREADS) \
  --top $(2) --seed $(3)
