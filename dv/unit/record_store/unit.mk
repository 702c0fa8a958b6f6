# =============================================================================
# unit.mk : record store unit test
# =============================================================================

UNIT_TESTS += test-record_store

RSTORE_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RSTORE_OUT    = $(BUILD)/unit/record_store
RSTORE_FILES := -I $(RSTORE_ROOT)/rtl/common $(RSTORE_ROOT)/rtl/pkg/bpdc_pkg.sv \
                $(addprefix $(RSTORE_ROOT)/,rtl/common/bpdc_ram_sp.sv rtl/common/bpdc_ram_read_stage.sv \
                rtl/common/bpdc_ram_1r1w.sv rtl/common/bpdc_fifo_sync.sv \
                rtl/common/bpdc_secded_enc.sv rtl/common/bpdc_secded_dec.sv \
                rtl/record_store/bpdc_record_store_free.sv \
                rtl/record_store/bpdc_record_store_write.sv \
                rtl/record_store/bpdc_record_store_read.sv \
                rtl/record_store/bpdc_record_store.sv \
                dv/formal/sby/bpdc_record_store_sva.sv \
                dv/unit/record_store/bpdc_record_store_tb.sv)
RSTORE_LOGS  := r1024_1.log r16_11.log r16384_5.log r1024_rand_4.log

# The layout, proof and default sizes on fixed seeds, then a random register
# state
.PHONY: test-record_store
test-record_store:
	@mkdir -p $(RSTORE_OUT) $(RESULTS)
	@cd $(RSTORE_OUT) && status=0; \
	$(call sim_run,$(RSTORE_FILES),bpdc_record_store_tb,1) > r1024_1.log 2>&1 || status=1; \
	$(call sim_run,$(RSTORE_FILES) -GNUM_RECORDS=16,bpdc_record_store_tb,11) \
	  > r16_11.log 2>&1 || status=1; \
	$(call sim_run,$(RSTORE_FILES) -GNUM_RECORDS=16384,bpdc_record_store_tb,5) \
	  > r16384_5.log 2>&1 || status=1; \
	$(call sim_run_rand,$(RSTORE_FILES),bpdc_record_store_tb,4,bpdc_record_store) \
	  > r1024_rand_4.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 4) f += 4 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(RSTORE_LOGS) > $(RESULTS)/test-record_store.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-record_store.log; \
	cat $(RESULTS)/test-record_store.log; \
	exit $$status
