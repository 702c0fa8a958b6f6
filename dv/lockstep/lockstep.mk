# =============================================================================
# lockstep.mk : top against a reference commit, cycle for cycle
# =============================================================================

REF            ?= 69da0d7
LOCKSTEP_BUILD ?= $(BUILD)/lockstep
LOCKSTEP_REF   := $(LOCKSTEP_BUILD)/ref-$(REF)
LOCKSTEP_DIR   := $(LOCKSTEP_BUILD)/run-$(REF)

# Bring-up, sealed traffic, settled frames, leads, recovery, slot map,
# resets, coincident closes and line rate
LOCKSTEP_TESTS ?= bringup sealed settled_frames lead_join_poison lead_load_one_dest \
                  settled_lag_reuse align_stop_queued recovery slot_map reset_core reset_mac \
                  close_coincide line_rate

# Extra plusargs of every run, for example +lockstep_plant=PORT
LOCKSTEP_EXTRA ?=

LOCKSTEP_SOURCES = $(TOP_SOURCES) -f $(LOCKSTEP_REF)/ref.f dv/lockstep/bpdc_lockstep.sv \
                   +lockstep_ref=$(REF) $(LOCKSTEP_EXTRA)

.PHONY: lockstep lockstep-ref

# The copy of a commit never changes, so it is made once, and a run of
# several cases under make -j, or beside lockstep-check, shares it. The
# script removes ref.f first and writes it last. The folder is named by REF
# as given, so a branch name that has moved needs its folder removed.
lockstep-ref: $(LOCKSTEP_REF)/ref.f

$(LOCKSTEP_REF)/ref.f:
	@mkdir -p $(LOCKSTEP_BUILD)
	@$(PYTHON) dv/lockstep/lockstep_ref.py --ref $(REF) --out $(LOCKSTEP_REF)

# Each case runs through the rule of its top-level test, so it keeps that
# test's sizes and plusargs, with the reference and the comparison added.
# Both tops start from X in place of the random start, which the simulator
# draws for each instance apart, so unreset data registers would differ.
lockstep-%: $(LOCKSTEP_REF)/ref.f
	@mkdir -p $(LOCKSTEP_DIR)
	@$(MAKE) --no-print-directory top-$* TOP_BUILD=$(LOCKSTEP_DIR) \
	  TOP_SOURCES="$(LOCKSTEP_SOURCES)" SUMMARIZED=$(SUMMARIZED) \
	  'sim_run_rand=$$(sim_run)'

lockstep: SUMMARIZED := 1
lockstep: $(addprefix lockstep-,$(LOCKSTEP_TESTS))
	@mkdir -p $(RESULTS)
	@( $(PYTHON) scripts/summarize.py $(LOCKSTEP_DIR) $(addprefix top-,$(LOCKSTEP_TESTS)); \
	   status=$$?; \
	   for test in $(LOCKSTEP_TESTS); do \
	     line=$$(grep -h '^lockstep: [0-9]* checks against' $(LOCKSTEP_DIR)/top-$$test.log \
	       2>/dev/null | tail -1); \
	     case "$$line" in \
	       "lockstep: 0 checks"*|"") echo "FAILED $$test: no lockstep checks"; status=1 ;; \
	       *" 0 mismatches") echo "$$test: $${line#lockstep: }" ;; \
	       *) echo "FAILED $$test: $${line#lockstep: }"; status=1 ;; \
	     esac; \
	   done; \
	   exit $$status ) > $(RESULTS)/lockstep.log 2>&1; status=$$?; \
	  echo "exit $$status" >> $(RESULTS)/lockstep.log; cat $(RESULTS)/lockstep.log; exit $$status

# The harness's own check: sealed traffic with tx_tvalid_o of the reference
# one MAC cycle late must stop on that port
LOCKSTEP_PLANT_TEST ?= sealed
LOCKSTEP_PLANT_PORT ?= tx_tvalid_o

.PHONY: lockstep-check
lockstep-check: $(LOCKSTEP_REF)/ref.f
	@mkdir -p $(LOCKSTEP_BUILD)/plant $(RESULTS)
	@rm -f $(LOCKSTEP_BUILD)/plant/top-$(LOCKSTEP_PLANT_TEST).log
	-@$(MAKE) --no-print-directory lockstep-$(LOCKSTEP_PLANT_TEST) SUMMARIZED=1 \
	  LOCKSTEP_DIR=$(LOCKSTEP_BUILD)/plant LOCKSTEP_EXTRA=+lockstep_plant=$(LOCKSTEP_PLANT_PORT)
	@log=$(LOCKSTEP_BUILD)/plant/top-$(LOCKSTEP_PLANT_TEST).log; \
	  { grep -h '^ERROR.*lockstep: \|^lockstep: [0-9]* checks' $$log; \
	    if grep -q 'lockstep: $(LOCKSTEP_PLANT_PORT) differs' $$log \
	       && grep -q '^lockstep: [0-9]* checks .*, 1 mismatches$$' $$log \
	       && grep -q '^exit [1-9]' $$log; \
	    then echo "lockstep-check: 1 passed, 0 failed"; \
	    else echo "lockstep-check: 0 passed, 1 failed"; fi; } > $(RESULTS)/lockstep-check.log; \
	  cat $(RESULTS)/lockstep-check.log; grep -q ' 1 passed, 0 failed' $(RESULTS)/lockstep-check.log
