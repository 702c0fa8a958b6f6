# =============================================================================
# unit.mk : common library unit tests
# =============================================================================

UNIT_TESTS += test-common

COMMON_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
COMMON_OUT    = $(BUILD)/unit/common
COMMON_FLAGS := -I $(COMMON_ROOT)/rtl/common $(COMMON_ROOT)/rtl/pkg/bpdc_pkg.sv

COMMON_ASYNC  := $(COMMON_FLAGS) $(addprefix $(COMMON_ROOT)/,rtl/common/bpdc_sync.sv \
                 rtl/common/bpdc_fifo_async.sv dv/unit/common/bpdc_fifo_async_tb.sv)
COMMON_SYNC   := $(COMMON_FLAGS) $(addprefix $(COMMON_ROOT)/,rtl/common/bpdc_ram_1r1w.sv \
                 rtl/common/bpdc_fifo_sync.sv dv/unit/common/bpdc_fifo_sync_tb.sv)
COMMON_SECDED := $(COMMON_FLAGS) $(addprefix $(COMMON_ROOT)/,rtl/common/bpdc_secded_enc.sv \
                 rtl/common/bpdc_secded_dec.sv dv/unit/common/bpdc_secded_tb.sv)
COMMON_RAM    := $(COMMON_FLAGS) $(addprefix $(COMMON_ROOT)/,rtl/common/bpdc_ram_sp.sv \
                 rtl/common/bpdc_ram_1r1w.sv rtl/common/bpdc_ram_read_stage.sv \
                 dv/unit/common/bpdc_ram_tb.sv)
COMMON_RESETS := $(COMMON_ASYNC) -G DEPTH=8 +reset_sequences
COMMON_PHASES := $(COMMON_ASYNC) -G DEPTH=8 +reset_phases
COMMON_META   := $(COMMON_FLAGS) $(addprefix $(COMMON_ROOT)/,dv/unit/common/meta/bpdc_sync.sv \
                 rtl/common/bpdc_fifo_async.sv dv/unit/common/bpdc_fifo_async_tb.sv) +reset_phases
COMMON_RESTART := $(COMMON_FLAGS) $(addprefix $(COMMON_ROOT)/,dv/unit/common/meta/bpdc_sync.sv \
                  rtl/common/bpdc_fifo_async.sv dv/unit/common/bpdc_fifo_async_tb.sv) +reset_restarts

# Coverage run under Verilator: the restarts with the synchronizer model
UNIT_COV_SRCS_common := +incdir+rtl/common -GDEPTH=8 rtl/pkg/bpdc_pkg.sv \
                        dv/unit/common/meta/bpdc_sync.sv rtl/common/bpdc_fifo_async.sv \
                        dv/unit/common/bpdc_fifo_async_tb.sv
UNIT_COV_TOP_common  := bpdc_fifo_async_tb
UNIT_COV_ARGS_common := +reset_restarts

# Each run writes its own log, and the target log holds the totals
.PHONY: test-common
test-common:
	@mkdir -p $(COMMON_OUT) $(RESULTS)
	@cd $(COMMON_OUT) && status=0; \
	$(call sim_run,$(COMMON_ASYNC),bpdc_fifo_async_tb,1) > async_1.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_ASYNC),bpdc_fifo_async_tb,7) > async_7.log 2>&1 || status=1; \
	$(call sim_run_rand,$(COMMON_ASYNC),bpdc_fifo_async_tb,3,bpdc_fifo_async) \
	  > async_rand_3.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_SYNC),bpdc_fifo_sync_tb,1) > sync_1.log 2>&1 || status=1; \
	$(call sim_run_rand,$(COMMON_SYNC),bpdc_fifo_sync_tb,5,bpdc_fifo_sync) \
	  > sync_rand_5.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_SECDED),bpdc_secded_tb,1) > secded_1.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_SECDED),bpdc_secded_tb,9) > secded_9.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_RAM) -G READ_LATENCY=2,bpdc_ram_tb,2) > ram_lat2_2.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_RAM) -G READ_LATENCY=3,bpdc_ram_tb,3) > ram_lat3_3.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_RAM) -G READ_LATENCY=4,bpdc_ram_tb,4) > ram_lat4_4.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_RESETS),bpdc_fifo_async_tb,1) > resets_1.log 2>&1 || status=1; \
	$(call sim_run,$(COMMON_RESETS),bpdc_fifo_async_tb,2) > resets_2.log 2>&1 || status=1; \
	$(call sim_run_rand,$(COMMON_RESETS),bpdc_fifo_async_tb,4,bpdc_fifo_async) \
	  > resets_rand_4.log 2>&1 || status=1; \
	$(call sim_run_rand_each,$(COMMON_PHASES),bpdc_fifo_async_tb,5,bpdc_fifo_async bpdc_sync) \
	  > phases_rand_5.log 2>&1 || status=1; \
	$(call sim_run_rand_each,$(COMMON_META) -G DEPTH=8,bpdc_fifo_async_tb,6,bpdc_fifo_async bpdc_sync) \
	  > phases_meta_6.log 2>&1 || status=1; \
	$(call sim_run_rand_each,$(COMMON_META),bpdc_fifo_async_tb,8,bpdc_fifo_async bpdc_sync) \
	  > phases_meta_8.log 2>&1 || status=1; \
	$(call sim_run_rand_each,$(COMMON_RESTART) -G DEPTH=8,bpdc_fifo_async_tb,4,bpdc_fifo_async bpdc_sync) \
	  > restarts_meta_4.log 2>&1 || status=1; \
	$(call sim_run_rand_each,$(COMMON_RESTART) -G DEPTH=8,bpdc_fifo_async_tb,9,bpdc_fifo_async bpdc_sync) \
	  > restarts_meta_9.log 2>&1 || status=1; \
	$(call sim_run_rand_each,$(COMMON_ASYNC) +reset_restarts,bpdc_fifo_async_tb,11,bpdc_fifo_async bpdc_sync) \
	  > restarts_11.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 19) f += 19 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  async_1.log async_7.log async_rand_3.log sync_1.log sync_rand_5.log \
	  secded_1.log secded_9.log ram_lat2_2.log ram_lat3_3.log ram_lat4_4.log \
	  resets_1.log resets_2.log resets_rand_4.log \
	  phases_rand_5.log phases_meta_6.log phases_meta_8.log \
	  restarts_meta_4.log restarts_meta_9.log restarts_11.log \
	  > $(RESULTS)/test-common.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-common.log; \
	cat $(RESULTS)/test-common.log; \
	exit $$status

include $(COMMON_ROOT)/dv/unit/common/mul.mk
