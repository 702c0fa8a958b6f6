# =============================================================================
# verilator.mk : top-level tests under Verilator with coverage
# =============================================================================

VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
VL_BUILD           := $(TOP_BUILD)/verilator
VL_BINARY          := $(VL_BUILD)/Vbpdc_tb

# Split output so the C++ compiles in parallel; one file of the whole block
# takes tens of minutes
VL_FLAGS := --binary --timing --assert --coverage -Wno-fatal -Wno-lint -Wno-style \
            --top-module bpdc_tb -CFLAGS -O2 -j 0 --output-split 5000 \
            --output-split-cfuncs 5000

.PHONY: coverage-top $(VL_BINARY)

$(VL_BINARY):
	@mkdir -p $(VL_BUILD)
	$(VERILATOR) $(VL_FLAGS) $(TOP_PARAMS) $(TOP_SOURCES) --Mdir $(VL_BUILD)/obj -o $(VL_BINARY) \
	  > $(VL_BUILD)/build.log 2>&1 || { tail -40 $(VL_BUILD)/build.log; exit 1; }

vl-%: $(VL_BINARY)
	@mkdir -p $(VL_BUILD)/cov
	@echo "coverage $*"
	@$(VL_BINARY) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) \
	  +verilator+coverage+file+$(VL_BUILD)/cov/$*.dat $(call TOP_PLUSARGS,$*,$(VL_BUILD)) \
	  > $(VL_BUILD)/vl-$*.log 2>&1; echo "exit $$?" >> $(VL_BUILD)/vl-$*.log

coverage-top: $(addprefix vl-,$(TOP_CASES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(VL_BUILD) $(addprefix vl-,$(TOP_CASES)) \
	  > $(RESULTS)/coverage-top.log 2>&1; echo "exit $$?" >> $(RESULTS)/coverage-top.log
	@$(VERILATOR_COVERAGE) --write-info $(VL_BUILD)/top.info $(VL_BUILD)/cov/*.dat \
	  >> $(RESULTS)/coverage-top.log 2>&1
	@$(VERILATOR_COVERAGE) --annotate $(VL_BUILD)/annotated --annotate-min 1 \
	  $(VL_BUILD)/cov/*.dat >> $(RESULTS)/coverage-top.log 2>&1
	@cat $(RESULTS)/coverage-top.log
