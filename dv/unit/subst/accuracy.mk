# =============================================================================
# accuracy.mk : substitution accuracy against the float64 model
# =============================================================================

UNIT_TESTS += test-subst-accuracy

ACCURACY_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
ACCURACY_OUT    = $(BUILD)/unit/subst_accuracy
ACCURACY_CASES := $(ACCURACY_ROOT)/dv/tests/cases/subst_accuracy.txt
ACCURACY_P4    := $(ACCURACY_ROOT)/dv/tests/cases/subst_accuracy_p4.txt
ACCURACY_FILES := -I $(ACCURACY_ROOT)/rtl/common $(ACCURACY_ROOT)/rtl/pkg/bpdc_pkg.sv \
                  $(wildcard $(ACCURACY_ROOT)/rtl/subst/*.sv) \
                  $(ACCURACY_ROOT)/rtl/common/bpdc_mul_pipe.sv \
                  $(ACCURACY_ROOT)/rtl/common/bpdc_ram_1r1w.sv \
                  $(ACCURACY_ROOT)/rtl/common/bpdc_ram_sp.sv \
                  $(ACCURACY_ROOT)/rtl/common/bpdc_ram_read_stage.sv \
                  $(ACCURACY_ROOT)/rtl/common/bpdc_secded_enc.sv \
                  $(ACCURACY_ROOT)/rtl/common/bpdc_secded_dec.sv \
                  $(ACCURACY_ROOT)/rtl/common/bpdc_fifo_sync.sv \
                  $(ACCURACY_ROOT)/dv/unit/subst/bpdc_subst_accuracy_tb.sv

# Random jobs of the long run, beside the committed edges
ACCURACY_LONG_JOBS ?= 20000
ACCURACY_LONG_SEED ?= 2

# $(call accuracy_run,CASES,SEED,LOG[,PARAMETERS])
accuracy_run = $(call sim_run,$(ACCURACY_FILES) $(4),bpdc_subst_accuracy_tb,$(2)) \
  +cases=$(1) > $(3) 2>&1

.PHONY: test-subst-accuracy test-subst-accuracy-long subst-accuracy-cases

# The committed cases at two seeds of backpressure, the second with a reset in
# mid-run, and at the smallest phasor count
test-subst-accuracy:
	@mkdir -p $(ACCURACY_OUT) $(RESULTS)
	@cd $(ACCURACY_OUT) && status=0; \
	$(call accuracy_run,$(ACCURACY_CASES),1,seed_1.log) || status=1; \
	$(call accuracy_run,$(ACCURACY_CASES),5,seed_5.log,+reset_job=300) || status=1; \
	$(call accuracy_run,$(ACCURACY_P4),3,phasors_4.log,-GNUM_PHASORS=4) || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 3) f += 3 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  seed_1.log seed_5.log phasors_4.log > $(RESULTS)/test-subst-accuracy.log || status=1; \
	grep -h "^worst" seed_1.log seed_5.log phasors_4.log \
	  >> $(RESULTS)/test-subst-accuracy.log; \
	echo "exit $$status" >> $(RESULTS)/test-subst-accuracy.log; \
	cat $(RESULTS)/test-subst-accuracy.log; \
	exit $$status

# Outside CI: fresh random jobs generated into the build folder
test-subst-accuracy-long:
	@mkdir -p $(ACCURACY_OUT) $(RESULTS)
	@$(PYTHON) $(ACCURACY_ROOT)/dv/tests/bpdc_subst_cases.py --seed $(ACCURACY_LONG_SEED) \
	  --random $(ACCURACY_LONG_JOBS) --output $(ACCURACY_OUT)/long_cases.txt
	@cd $(ACCURACY_OUT) && status=0; \
	$(call accuracy_run,$(ACCURACY_OUT)/long_cases.txt,$(ACCURACY_LONG_SEED),long.log) \
	  || status=1; \
	grep -h "^[0-9]* passed, [0-9]* failed\|^worst" long.log \
	  > $(RESULTS)/test-subst-accuracy-long.log; \
	grep -q "^[0-9]* passed, 0 failed" long.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-subst-accuracy-long.log; \
	cat $(RESULTS)/test-subst-accuracy-long.log; \
	exit $$status

# Regenerates the committed cases
subst-accuracy-cases:
	$(PYTHON) $(ACCURACY_ROOT)/dv/tests/bpdc_subst_cases.py
	$(PYTHON) $(ACCURACY_ROOT)/dv/tests/bpdc_subst_cases.py --seed 4 --phasors 4 \
	  --output $(ACCURACY_P4)
