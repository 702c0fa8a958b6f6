# =============================================================================
# synth.mk : make functions of the synthesis tool
# =============================================================================

GATESYN     ?= gatesyn
SYNTH_TCL   := $(dir $(lastword $(MAKEFILE_LIST)))synth.tcl
SYNTH_JOBS  ?= 8

# Another draw of the same netlist's cells, which moves its placement too
SYNTH_SEED  ?= 0

# Share of the period kept free on paths whose wires cross much of the die
SYNTH_DIE_MARGIN ?= 0.2

# -----------------------------------------------------------------------------
# ASAP7 slow corner
# -----------------------------------------------------------------------------

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYNTH_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
                asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# Macro libraries count time in ns, so they are read after the cells (ps)
SYNTH_MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib \
                                      $(ASAP7_LIB_DIR)/fakeregfile_*.lib))

SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

ASAP7_DIR        ?= $(FLOW_HOME)/platforms/asap7
ASAP7_TECH_LEF   := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef
ASAP7_CELL_LEF   := $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
ASAP7_MACRO_LEFS := $(patsubst $(ASAP7_LIB_DIR)/%.lib,$(ASAP7_DIR)/lef/%.lef,$(SYNTH_MACRO_LIBS))

# -----------------------------------------------------------------------------
# Functions
# -----------------------------------------------------------------------------

# $(call synth_run,TOP,FILELIST,SDC,OUTDIR,DEFINES,PARAMS)
# Writes netlist.v, timing.rpt, results.rpt and cells.rpt into OUTDIR.
synth_run = mkdir -p $(4) && $(GATESYN) $(SYNTH_TCL) \
  top=$(1) flist=$(2) "sdc=$(3)" out=$(4) "defines=$(5)" "params=$(6)" \
  "libs=$(SYNTH_LIBS)" "macro_libs=$(SYNTH_MACRO_LIBS)" \
  "dont_use=$(SYNTH_DONT_USE)" threads=$(SYNTH_JOBS) seed=$(SYNTH_SEED) die_margin=$(SYNTH_DIE_MARGIN) \
  > $(4)/synth.log 2>&1 || { tail -n 40 $(4)/synth.log; exit 1; }

# $(call synth_summary,OUTDIR): cells, worst setup slack, worst path ends,
# then the macro count by kind and by instance (per RAM in OUTDIR/macros.txt)
synth_summary = sh $(dir $(SYNTH_TCL))synth_summary.sh $(1) \
  && sh $(dir $(SYNTH_TCL))macro_summary.sh $(1)

# $(call place_run,TOP,SCRIPT,SDC,OUTDIR,UTILIZATION): placed timing of the
# netlist in OUTDIR, written to place_slack.rpt and place_timing.rpt there
place_run = env DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(4)/netlist.v SDC_FILE=$(3) \
  REPORTS_DIR=$(4) PLATFORM_DIR=$(ASAP7_DIR) TECH_LEF=$(ASAP7_TECH_LEF) \
  SC_LEF=$(ASAP7_CELL_LEF) "ADDITIONAL_LEFS=$(ASAP7_MACRO_LEFS)" \
  "LIB_FILES=$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)" "DONT_USE_CELLS=$(SYNTH_DONT_USE)" \
  CORE_UTILIZATION=$(5) PLACE_DENSITY=0.6 PLACE_SITE=asap7sc7p5t MACRO_PLACE_HALO=2 \
  IO_PLACER_H=M4 IO_PLACER_V=M5 \
  $(LAYPNR) -exit $(2) > $(4)/place.log 2>&1 || { tail -n 20 $(4)/place.log; exit 1; }

# $(call place_summary,OUTDIR): worst setup slack after placement and its ends
place_summary = sh $(dir $(SYNTH_TCL))place_summary.sh $(1)
