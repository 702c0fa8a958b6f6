# =============================================================================
# unit.mk : crypto unit test
# =============================================================================

UNIT_TESTS += test-crypto

CRYPTO_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
CRYPTO_OUT    = $(BUILD)/unit/crypto
CRYPTO_FILES := -I $(CRYPTO_ROOT)/rtl/common -I $(CRYPTO_ROOT)/dv/unit/crypto \
                $(CRYPTO_ROOT)/rtl/pkg/bpdc_pkg.sv \
                $(addprefix $(CRYPTO_ROOT)/,rtl/crypto/bpdc_crypto_pkg.sv \
                rtl/common/bpdc_ram_1r1w.sv \
                rtl/common/bpdc_ram_sp.sv \
                rtl/common/bpdc_fifo_sync.sv \
                rtl/crypto/bpdc_aes_sbox.sv \
                rtl/crypto/bpdc_aes_round.sv \
                rtl/crypto/bpdc_aes_pipe.sv \
                rtl/crypto/bpdc_gf128_mul.sv \
                rtl/crypto/bpdc_crypto_ghash.sv \
                rtl/crypto/bpdc_crypto_keys.sv \
                rtl/crypto/bpdc_crypto_hold.sv \
                rtl/crypto/bpdc_crypto_rx_front.sv \
                rtl/crypto/bpdc_crypto_rx.sv \
                rtl/crypto/bpdc_crypto_drain.sv \
                rtl/crypto/bpdc_crypto_seal.sv \
                rtl/crypto/bpdc_crypto.sv \
                dv/unit/crypto/bpdc_crypto_tb.sv)
CRYPTO_TB    := bpdc_crypto_tb
CRYPTO_ARGS   = $(CRYPTO_FILES) +cases=$(GCM_CASES)
CRYPTO_LOGS  := seed_1.log seed_2.log s512_3.log rand_4.log

# Two fixed seeds, the largest stream count, then one from a random
# register state. The sealed data case reads the cipher cases.
.PHONY: test-crypto
test-crypto:
	@mkdir -p $(CRYPTO_OUT) $(RESULTS)
	@cd $(CRYPTO_OUT) && status=0; \
	$(call sim_run,$(CRYPTO_ARGS),$(CRYPTO_TB),1) > seed_1.log 2>&1 || status=1; \
	$(call sim_run,$(CRYPTO_ARGS),$(CRYPTO_TB),2) > seed_2.log 2>&1 || status=1; \
	$(call sim_run,$(CRYPTO_ARGS) -GNUM_STREAMS=512,$(CRYPTO_TB),3) \
	  > s512_3.log 2>&1 || status=1; \
	$(call sim_run_rand,$(CRYPTO_ARGS),$(CRYPTO_TB),4,bpdc_crypto) > rand_4.log 2>&1 \
	  || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 4) f += 4 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(CRYPTO_LOGS) > $(RESULTS)/test-crypto.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-crypto.log; \
	cat $(RESULTS)/test-crypto.log; \
	exit $$status

include $(CRYPTO_ROOT)/dv/unit/crypto/gcm.mk

# Verilator build of the first run, for the cover points of make coverage
UNIT_COV_SRCS_crypto := +incdir+rtl/common+dv/unit/crypto \
                        $(patsubst $(CRYPTO_ROOT)/%,%,$(filter %.sv,$(CRYPTO_FILES)))
UNIT_COV_TOP_crypto  := $(CRYPTO_TB)
UNIT_COV_ARGS_crypto  = +cases=$(GCM_CASES)
