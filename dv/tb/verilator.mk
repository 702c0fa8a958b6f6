# =============================================================================
# verilator.mk : top-level tests under Verilator with coverage
# =============================================================================

VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
VL_BUILD           := $(TOP_BUILD)/verilator
VL_JOBS            ?= 2

# Line, branch and user points only. Toggle and expression points are not a
# target and took most of the compile time.
VL_FLAGS := --binary --timing --assert --x-initial-edge --coverage-line --coverage-user -Wno-fatal -Wno-lint \
            -Wno-style --top-module bpdc_tb -CFLAGS -O2 -j $(VL_JOBS) --output-split 5000 \
            --output-split-cfuncs 5000

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# One build at the sizes of the default set, and a second at WINDOW 16 for
# the tests that need the smallest window
VL_BINARY          := $(VL_BUILD)/Vbpdc_tb
VL_BINARY_WINDOW16 := $(VL_BUILD)/window16/Vbpdc_tb
VL_PARAMS_WINDOW16 := -GNUM_STREAMS=16 -GWINDOW=16 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                      -GRETX_BYTES=65536 -GTX_ENTRIES=128

VL_CASES_WINDOW16 := window_horizon
VL_CASES          := $(filter-out $(VL_CASES_WINDOW16),$(TOP_CASES))

# Every RTL source and every testbench file of the top-level build, bind
# files included
VL_DEPS := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f') \
           $(filter dv/%,$(TOP_SOURCES))

# $(call vl_rules,BINARY,PARAMS): a build is redone when a source or its
# command changes, so one make call builds each binary once and the next
# call reuses it
define vl_rules
$(dir $(1))command.txt: FORCE
	@mkdir -p $(dir $(1))
	@echo '$$(VL_FLAGS) $(2)' | cmp -s - $$@ || echo '$$(VL_FLAGS) $(2)' > $$@

$(1): $(dir $(1))command.txt $$(VL_DEPS)
	$$(VERILATOR) $$(VL_FLAGS) $(2) $$(TOP_SOURCES) --Mdir $(dir $(1))obj -o $(1) \
	  > $(dir $(1))build.log 2>&1 || { tail -40 $(dir $(1))build.log; exit 1; }
endef

.PHONY: coverage-top FORCE

$(eval $(call vl_rules,$(VL_BINARY),$(TOP_PARAMS)))
$(eval $(call vl_rules,$(VL_BINARY_WINDOW16),$(VL_PARAMS_WINDOW16)))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# $(call vl_run,BINARY,CASE)
# Every variable starts at zero. With random values Verilator sees no edge on
# an asynchronous reset input that starts low, so flops behind the reset
# synchronizers would hold random values at the first clock edge. The
# simulator runs of make test start from a random state.
define vl_run
	@mkdir -p $(VL_BUILD)/cov
	@rm -f $(VL_BUILD)/cov/$(2).dat
	@echo "coverage $(2)"
	@$(1) +verilator+rand+reset+0 +verilator+seed+$(TOP_SEED) \
	  +verilator+coverage+file+$(VL_BUILD)/cov/$(2).dat $(call TOP_PLUSARGS,$(2),$(VL_BUILD)) \
	  > $(VL_BUILD)/vl-$(2).log 2>&1; echo "exit $$?" >> $(VL_BUILD)/vl-$(2).log
endef

# A failing assertion stops a Verilator run before it writes its points.
# Two transmit-side tests trip an assertion as a known issue, so their runs
# take every error and end on the test's own result.
vl-cover_tx_ring vl-cover_tx_rt_overrun: TOP_EXTRA = +verilator+error+limit+100000

$(addprefix vl-,$(VL_CASES)): vl-%: $(VL_BINARY)
	$(call vl_run,$(VL_BINARY),$*)

$(addprefix vl-,$(VL_CASES_WINDOW16)): vl-%: $(VL_BINARY_WINDOW16)
	$(call vl_run,$(VL_BINARY_WINDOW16),$*)

# -----------------------------------------------------------------------------
# Totals
# -----------------------------------------------------------------------------

# The point files of the runs are merged into one, which the check reads for
# the cover properties. A missing file stops the merge, so the log then has
# no totals and the check fails.
VL_MERGED      := $(VL_BUILD)/merged.dat
VL_POINT_FILES  = $(patsubst %,$(VL_BUILD)/cov/%.dat,$(TOP_CASES))

coverage-top: $(addprefix vl-,$(TOP_CASES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(VL_BUILD) $(addprefix vl-,$(TOP_CASES)) \
	  > $(RESULTS)/coverage-top.log 2>&1; echo "exit $$?" >> $(RESULTS)/coverage-top.log
	@rm -f $(VL_MERGED)
	@$(VERILATOR_COVERAGE) --write $(VL_MERGED) $(VL_POINT_FILES) \
	  >> $(RESULTS)/coverage-top.log 2>&1 || echo "merge failed" >> $(RESULTS)/coverage-top.log
	@$(VERILATOR_COVERAGE) --write-info $(VL_BUILD)/top.info $(VL_MERGED) \
	  >> $(RESULTS)/coverage-top.log 2>&1 || echo "merge failed" >> $(RESULTS)/coverage-top.log
	@rm -rf $(VL_BUILD)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(VL_BUILD)/annotated --annotate-min 1 $(VL_MERGED) \
	  >> $(RESULTS)/coverage-top.log 2>&1 || echo "merge failed" >> $(RESULTS)/coverage-top.log
	@cat $(RESULTS)/coverage-top.log
