# =============================================================================
# gcm.mk : cipher testbench against generated cases
# =============================================================================

UNIT_TESTS += test-gcm

GCM_OUT    = $(BUILD)/unit/gcm
GCM_CASES := $(CRYPTO_ROOT)/dv/tests/cases/gcm_unit.txt
GCM_REKEY := $(CRYPTO_ROOT)/dv/tests/cases/gcm_rekey.txt
GCM_GEN   := $(CRYPTO_ROOT)/dv/tests/gen_gcm_cases.py
GCM_SRCS   = $(filter-out %_tb.sv,$(CRYPTO_FILES)) $(CRYPTO_ROOT)/dv/unit/crypto/bpdc_gcm_tb.sv
GCM_FILES  = $(GCM_SRCS) +cases=$(GCM_CASES)
GCM_LOGS  := seed_1.log seed_2.log rand_3.log rekey_4.log

# The cases are committed; regenerate them after a change to the generator
.PHONY: test-gcm gcm-cases
gcm-cases:
	$(PYTHON) $(GCM_GEN) --out $(GCM_CASES)
	$(PYTHON) $(GCM_GEN) --rekey --out $(GCM_REKEY)

# Two seeds for the handshake timing, one from a random register state, then
# commits of every slot under line-rate traffic
test-gcm:
	@mkdir -p $(GCM_OUT) $(RESULTS)
	@cd $(GCM_OUT) && status=0; \
	$(call sim_run,$(GCM_FILES),bpdc_gcm_tb,1) > seed_1.log 2>&1 || status=1; \
	$(call sim_run,$(GCM_FILES),bpdc_gcm_tb,2) > seed_2.log 2>&1 || status=1; \
	$(call sim_run_rand,$(GCM_FILES),bpdc_gcm_tb,3,bpdc_crypto) > rand_3.log 2>&1 || status=1; \
	$(call sim_run,$(GCM_SRCS) +cases=$(GCM_REKEY),bpdc_gcm_tb,4) > rekey_4.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 4) f += 4 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(GCM_LOGS) > $(RESULTS)/test-gcm.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-gcm.log; \
	cat $(RESULTS)/test-gcm.log; \
	exit $$status
