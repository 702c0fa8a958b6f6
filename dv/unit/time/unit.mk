# =============================================================================
# unit.mk : time unit tests
# =============================================================================

UNIT_TESTS += test-time

TIME_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TIME_OUT    = $(BUILD)/unit/time
TIME_FILES := -I $(TIME_ROOT)/rtl/common $(addprefix $(TIME_ROOT)/,rtl/pkg/bpdc_pkg.sv \
              rtl/time/bpdc_time_pkg.sv rtl/common/bpdc_sync.sv rtl/common/bpdc_fifo_async.sv \
              rtl/time/bpdc_time_phc.sv rtl/time/bpdc_time_snap.sv \
              rtl/time/bpdc_time_shadow.sv rtl/time/bpdc_time.sv dv/unit/time/bpdc_time_tb.sv)

.PHONY: test-time
test-time:
	@mkdir -p $(TIME_OUT) $(RESULTS)
	@cd $(TIME_OUT) && status=0; \
	$(call sim_run,$(TIME_FILES),bpdc_time_tb,1) > time_1.log 2>&1 || status=1; \
	$(call sim_run,$(TIME_FILES),bpdc_time_tb,2) > time_2.log 2>&1 || status=1; \
	$(call sim_run_rand,$(TIME_FILES),bpdc_time_tb,3,bpdc_time) > time_rand_3.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 3) f += 3 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  time_1.log time_2.log time_rand_3.log \
	  > $(RESULTS)/test-time.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-time.log; \
	cat $(RESULTS)/test-time.log; \
	exit $$status
