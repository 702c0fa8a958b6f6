# =============================================================================
# verilator.mk : top-level tests under Verilator with coverage
# =============================================================================

VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
VL_BUILD           := $(TOP_BUILD)/verilator
VL_JOBS            ?= 2

# Line, branch and user points only. Toggle and expression points are not a
# target and took most of the compile time.
# No --x-initial-edge here, because it runs every clocked assertion at time 0,
# before the testbench's resets have fallen, on whatever the flops start at.
# The testbench gives every asynchronous reset a real falling edge instead.
VL_FLAGS := --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint \
            -Wno-style --top-module bpdc_tb -CFLAGS -O2 -j $(VL_JOBS) --output-split 5000 \
            --output-split-cfuncs 5000

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# One build at the sizes of the default set, a second at WINDOW 16 for the
# tests that need the smallest window, and a third at 128 streams for the
# tests that fill the record store or need segments of 69 records
VL_BINARY            := $(VL_BUILD)/Vbpdc_tb
VL_BINARY_WINDOW16   := $(VL_BUILD)/window16/Vbpdc_tb
VL_PARAMS_WINDOW16   := -GNUM_STREAMS=16 -GWINDOW=16 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                        -GRETX_BYTES=65536 -GTX_ENTRIES=128
VL_BINARY_STREAMS128 := $(VL_BUILD)/streams128/Vbpdc_tb

VL_CASES_WINDOW16    := window_horizon
VL_CASES_STREAMS128  := records_full segment_cap segment_cap_16000 lead_settled_copies mtu_mid_walk \
                        $(TOP_LOAD_CASES) $(TOP_DRAIN_CASES) lead_load_one_dest_20_long \
                        settled_cap_10us

VL_ALL_CASES         := $(TOP_CASES)
VL_CASES             := $(filter-out $(VL_CASES_WINDOW16) $(VL_CASES_STREAMS128),$(VL_ALL_CASES))

# Runs of the default build outside the coverage totals
VL_EXTRA_CASES       := reset_spacing_full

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

coverage-top coverage-units: SUMMARIZED := 1

$(eval $(call vl_rules,$(VL_BINARY),$(TOP_PARAMS)))
$(eval $(call vl_rules,$(VL_BINARY_WINDOW16),$(VL_PARAMS_WINDOW16)))
$(eval $(call vl_rules,$(VL_BINARY_STREAMS128),$(TOP_PARAMS_STREAMS128)))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# $(call vl_run,BINARY,CASE)
# Every variable starts at zero. The runs from a random start are vlrand-%.
define vl_run
	@mkdir -p $(VL_BUILD)/cov
	@rm -f $(VL_BUILD)/cov/$(2).dat
	@echo "coverage $(2)"
	@$(1) +verilator+rand+reset+0 +verilator+seed+$(TOP_SEED) \
	  +verilator+coverage+file+$(VL_BUILD)/cov/$(2).dat $(call TOP_PLUSARGS,$(2),$(VL_BUILD)) \
	  > $(VL_BUILD)/vl-$(2).log 2>&1; echo "exit $$?" >> $(VL_BUILD)/vl-$(2).log
	@$(call run_status,$(VL_BUILD)/vl-$(2).log,vl-$(2))
endef

$(addprefix vl-,$(VL_CASES) $(VL_EXTRA_CASES)): vl-%: $(VL_BINARY)
	$(call vl_run,$(VL_BINARY),$*)

$(addprefix vl-,$(VL_CASES_WINDOW16)): vl-%: $(VL_BINARY_WINDOW16)
	$(call vl_run,$(VL_BINARY_WINDOW16),$*)

$(addprefix vl-,$(VL_CASES_STREAMS128)): vl-%: $(VL_BINARY_STREAMS128)
	$(call vl_run,$(VL_BINARY_STREAMS128),$*)

# vlrand-seedN-CASE: CASE at seed N with every variable random at the start,
# for test-top-rand
vlrand-%: seed = $(patsubst seed%,%,$(word 1,$(subst -, ,$*)))
vlrand-%: case = $(word 2,$(subst -, ,$*))
vlrand-%: $(VL_BINARY)
	@mkdir -p $(VL_BUILD)/rand $(TOP_BUILD)/rand
	@echo "verilator $(case) at seed $(seed)"
	@$(VL_BINARY) +verilator+rand+reset+2 +verilator+seed+$(seed) \
	  +verilator+coverage+file+$(VL_BUILD)/rand/$*.dat +test=$(case) +peer=$(TOP_PEER) \
	  +pcap=$(VL_BUILD)/rand/$*.pcap +seed=$(seed) \
	  > $(TOP_BUILD)/rand/vlrand-$*.log 2>&1; echo "exit $$?" >> $(TOP_BUILD)/rand/vlrand-$*.log
	@$(call run_status,$(TOP_BUILD)/rand/vlrand-$*.log,vlrand-$*)

# -----------------------------------------------------------------------------
# Totals
# -----------------------------------------------------------------------------

# The point files of the runs are merged into one, which the check reads for
# the cover properties. A missing file stops the merge, so the log then has
# no totals and the check fails.
VL_MERGED      := $(VL_BUILD)/merged.dat
VL_POINT_FILES  = $(patsubst %,$(VL_BUILD)/cov/%.dat,$(VL_ALL_CASES))

coverage-top: $(addprefix vl-,$(VL_ALL_CASES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(VL_BUILD) $(addprefix vl-,$(VL_ALL_CASES)) \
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

# -----------------------------------------------------------------------------
# Unit testbenches
# -----------------------------------------------------------------------------

# Unit testbenches whose cover points count towards the gate. A unit joins
# the list when its unit.mk sets UNIT_COV_SRCS_<unit> and UNIT_COV_TOP_<unit>,
# and UNIT_COV_ARGS_<unit> for plusargs of the run.
# Line and branch figures are taken from the top-level runs alone.
UNIT_COV_TBS      ?= tx_transport
UNIT_COV_TBS      += timer_wheel rx_parser tx_path
UNIT_COV_TBS      += crypto aligner
UNIT_COV_TBS      += common
UNIT_COV_BUILD    := $(VL_BUILD)/unit
UNIT_COV_FLAGS    := --binary --timing --assert --x-initial-edge --coverage-line --coverage-user \
                     -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -CFLAGS -O1 -j $(VL_JOBS)
UNIT_COV_POINTS    = $(foreach unit,$(UNIT_COV_TBS),$(UNIT_COV_BUILD)/$(unit)/cov.dat)
UNIT_COV_RTL_DEPS := $(shell find rtl -name '*.sv' -o -name '*.svh')

# $(call unit_cov_rules,UNIT)
define unit_cov_rules
$(UNIT_COV_BUILD)/$(1)/command.txt: FORCE
	@mkdir -p $$(dir $$@)
	@echo '$$(UNIT_COV_FLAGS) $$(UNIT_COV_TOP_$(1)) $$(UNIT_COV_SRCS_$(1))' | cmp -s - $$@ \
	  || echo '$$(UNIT_COV_FLAGS) $$(UNIT_COV_TOP_$(1)) $$(UNIT_COV_SRCS_$(1))' > $$@

$(UNIT_COV_BUILD)/$(1)/Vtb: $(UNIT_COV_BUILD)/$(1)/command.txt $$(UNIT_COV_RTL_DEPS) \
                            $$(filter dv/%,$$(UNIT_COV_SRCS_$(1)))
	$$(VERILATOR) $$(UNIT_COV_FLAGS) --top-module $$(UNIT_COV_TOP_$(1)) $$(UNIT_COV_SRCS_$(1)) \
	  --Mdir $(UNIT_COV_BUILD)/$(1)/obj -o $$@ > $(UNIT_COV_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(UNIT_COV_BUILD)/$(1)/build.log; exit 1; }

vlunit-$(1): $(UNIT_COV_BUILD)/$(1)/Vtb
	@rm -f $(UNIT_COV_BUILD)/$(1)/cov.dat
	@echo "coverage unit $(1)"
	@$$< +verilator+rand+reset+0 +verilator+seed+1 $$(UNIT_COV_ARGS_$(1)) \
	  +verilator+coverage+file+$(UNIT_COV_BUILD)/$(1)/cov.dat \
	  > $(VL_BUILD)/vlunit-$(1).log 2>&1; echo "exit $$$$?" >> $(VL_BUILD)/vlunit-$(1).log
	@$$(call run_status,$(VL_BUILD)/vlunit-$(1).log,vlunit-$(1))
endef

$(foreach unit,$(UNIT_COV_TBS),$(eval $(call unit_cov_rules,$(unit))))

.PHONY: coverage-units $(addprefix vlunit-,$(UNIT_COV_TBS))
coverage-units: $(addprefix vlunit-,$(UNIT_COV_TBS))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(VL_BUILD) $(addprefix vlunit-,$(UNIT_COV_TBS)) \
	  > $(RESULTS)/coverage-units.log 2>&1; echo "exit $$?" >> $(RESULTS)/coverage-units.log
	@cat $(RESULTS)/coverage-units.log
