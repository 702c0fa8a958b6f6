# =============================================================================
# Makefile : lint, test, elaboration and sign-off targets
# =============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -o pipefail -c
.DEFAULT_GOAL := all

ROOT   := $(abspath .)
BUILD  ?= $(ROOT)/build
PYTHON ?= python3

include tools/tools.mk
include syn/synth.mk
include syn/pnr.mk

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# default: largest sizes, min: smallest legal sizes, proof: formal sizes,
# layout: the sizes that make pnr places and routes
BUILDS := default min proof layout

# Builds linted again with the RAM macros in place
MACRO_LINT_BUILDS := default layout
MACRO_MODELS      := dv/tb/gate/bpdc_macro_models.sv

VERILATOR ?= verilator
SLANG     ?= slang
VERIBLE   ?= verible-verilog-format

LINT_FLAGS := --lint-only -Wall -Irtl/common rtl/lint/waivers.vlt

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

UNIT_TESTS :=
TOP_TESTS  :=
RESULTS    := $(BUILD)/results

# A run that writes its own log fails make when the log fails, by the rule of
# scripts/summarize.py, whether or not it is a known issue. A target that
# summarizes several runs sets SUMMARIZED, which its runs inherit, so every
# run goes ahead and the summary gives the verdict.
# $(call run_status,LOG,NAME), where LOG is NAME.log
run_status = $(if $(SUMMARIZED),true,$(PYTHON) scripts/summarize.py --strict $(dir $(1)) $(2) \
             || { echo "log: $(1)"; exit 1; })

UNIT_DIRS := common rx_parser time crypto rx_transport timer_wheel record_store aligner \
             subst out_builder tx_transport tx_path ctrl
include $(addprefix dv/unit/,$(addsuffix /unit.mk,$(UNIT_DIRS)))
include dv/tb/top.mk
include dv/lockstep/lockstep.mk
include dv/formal/sby/formal.mk
include dv/formal/murphi/model.mk
include scripts/mutants.mk
include dv/formal/eqy/eqy.mk

.PHONY: all lint lint-format elab test coverage clean $(addprefix lint-,$(BUILDS)) \
        $(addprefix elab-,$(BUILDS)) $(addprefix lint-macros-,$(MACRO_LINT_BUILDS))

all: lint elab test

lint: lint-format $(addprefix lint-,$(BUILDS)) $(addprefix lint-macros-,$(MACRO_LINT_BUILDS))

# Every RTL source in the formatter's default settings, so a file that would
# change fails and is listed
RTL_SOURCES := $(sort $(shell find rtl -name '*.sv' -o -name '*.svh'))

lint-format:
	@status=0; \
	for file in $(RTL_SOURCES); do \
	  $(VERIBLE) --failsafe_success=false $$file | cmp -s - $$file \
	    || { echo "not formatted: $$file"; status=1; }; \
	done; \
	[ $$status -eq 0 ] && echo "format: $(words $(RTL_SOURCES)) files formatted"; \
	exit $$status

define lint_rule
lint-$(1):
	$$(VERILATOR) $$(LINT_FLAGS) -f rtl/bpdc_$(1).f --top-module bpdc_top
	$$(SLANG) -q -Irtl/common -f rtl/bpdc_$(1).f --top bpdc_top
endef
$(foreach build,$(BUILDS),$(eval $(call lint_rule,$(build))))

# The macro path of the RAM wrappers, with the macros' behavioural models in
# place of the platform's cells. The models carry a timescale, so the RTL
# takes the same one. Slang warnings fail here.
define lint_macros_rule
lint-macros-$(1):
	$$(VERILATOR) $$(LINT_FLAGS) +define+BPDC_MACROS --timescale 1ps/1ps \
	  -f rtl/bpdc_$(1).f $$(MACRO_MODELS) --top-module bpdc_top
	$$(SLANG) -q -Werror --timescale 1ps/1ps -Irtl/common +define+BPDC_MACROS \
	  -f rtl/bpdc_$(1).f $$(MACRO_MODELS) --top bpdc_top
endef
$(foreach build,$(MACRO_LINT_BUILDS),$(eval $(call lint_macros_rule,$(build))))

elab: $(addprefix elab-,$(BUILDS))

define elab_rule
elab-$(1):
	@mkdir -p $$(BUILD)/elab
	$$(call elab_run,rtl/bpdc_$(1).f,bpdc_top) > $$(BUILD)/elab/$(1).log 2>&1 \
	  || { cat $$(BUILD)/elab/$(1).log; exit 1; }
	@echo "elab $(1): no latch, loop, undriven or multiply driven net"
endef
$(foreach build,$(BUILDS),$(eval $(call elab_rule,$(build))))

# Every test target leaves its log in $(RESULTS), so one failing target does
# not hide the others; the summary judges them all
test:
	@mkdir -p $(RESULTS)
	-@$(MAKE) --no-print-directory -k $(UNIT_TESTS) $(TOP_TESTS)
	@$(PYTHON) scripts/summarize.py $(RESULTS) $(UNIT_TESTS) $(TOP_TESTS)

# Top-level tests and the listed unit testbenches under Verilator, then the
# line and branch targets of the top-level runs and the cover points of all
coverage: coverage-top coverage-units
	@$(PYTHON) scripts/coverage_check.py $(RESULTS)/coverage-top.log $(VL_MERGED) \
	  $(RESULTS)/coverage-units.log $(UNIT_COV_POINTS)

clean:
	rm -rf $(BUILD)
