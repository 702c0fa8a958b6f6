# =============================================================================
# unit.mk : timer wheel unit tests
# =============================================================================

UNIT_TESTS += test-timer_wheel

WHEEL_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
WHEEL_OUT      = $(BUILD)/unit/timer_wheel
WHEEL_FLAGS   := -I $(WHEEL_ROOT)/rtl/common $(WHEEL_ROOT)/rtl/pkg/bpdc_pkg.sv
WHEEL_FILES   := $(WHEEL_FLAGS) $(addprefix $(WHEEL_ROOT)/,rtl/common/bpdc_ram_1r1w.sv \
                 rtl/common/bpdc_fifo_sync.sv rtl/common/bpdc_mul_pipe.sv \
                 rtl/aligner/bpdc_slot_delay.sv rtl/aligner/bpdc_slot_map.sv \
                 rtl/aligner/bpdc_slot_back.sv rtl/timer_wheel/bpdc_close_track.sv \
                 rtl/timer_wheel/bpdc_tmr_buckets.sv rtl/timer_wheel/bpdc_timer_wheel.sv \
                 dv/formal/sby/bpdc_timer_wheel_sva.sv dv/formal/sby/bpdc_tmr_delivery_sva.sv \
                 dv/unit/timer_wheel/bpdc_timer_wheel_tb.sv)
WHEEL_BUCKETS := $(WHEEL_FLAGS) $(addprefix $(WHEEL_ROOT)/,rtl/common/bpdc_ram_1r1w.sv \
                 rtl/common/bpdc_fifo_sync.sv rtl/timer_wheel/bpdc_tmr_buckets.sv \
                 dv/formal/sby/bpdc_tmr_delivery_sva.sv dv/unit/timer_wheel/bpdc_tmr_buckets_tb.sv)
WHEEL_LOGS    := wheel_1.log wheel_2.log wheel_rand_3.log wheel_track_rand_4.log \
                 buckets_1.log buckets_2.log buckets_s512_3.log buckets_rand_4.log

# Each run writes its own log, and the target log holds the totals
.PHONY: test-timer_wheel
test-timer_wheel:
	@mkdir -p $(WHEEL_OUT) $(RESULTS)
	@cd $(WHEEL_OUT) && status=0; \
	$(call sim_run,$(WHEEL_FILES),bpdc_timer_wheel_tb,1) > wheel_1.log 2>&1 || status=1; \
	$(call sim_run,$(WHEEL_FILES),bpdc_timer_wheel_tb,2) > wheel_2.log 2>&1 || status=1; \
	$(call sim_run_rand,$(WHEEL_FILES),bpdc_timer_wheel_tb,3,bpdc_timer_wheel) \
	  > wheel_rand_3.log 2>&1 || status=1; \
	$(call sim_run_rand,$(WHEEL_FILES),bpdc_timer_wheel_tb,4,bpdc_close_track) \
	  > wheel_track_rand_4.log 2>&1 || status=1; \
	$(call sim_run,$(WHEEL_BUCKETS),bpdc_tmr_buckets_tb,1) > buckets_1.log 2>&1 || status=1; \
	$(call sim_run,$(WHEEL_BUCKETS),bpdc_tmr_buckets_tb,2) > buckets_2.log 2>&1 || status=1; \
	$(call sim_run,$(WHEEL_BUCKETS) -G NumStreams=512,bpdc_tmr_buckets_tb,3) \
	  > buckets_s512_3.log 2>&1 || status=1; \
	$(call sim_run_rand,$(WHEEL_BUCKETS),bpdc_tmr_buckets_tb,4,bpdc_tmr_buckets) \
	  > buckets_rand_4.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 8) f += 8 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(WHEEL_LOGS) > $(RESULTS)/test-timer_wheel.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-timer_wheel.log; \
	cat $(RESULTS)/test-timer_wheel.log; \
	exit $$status

# Verilator build of the first run, for the cover points of make coverage
UNIT_COV_SRCS_timer_wheel := +incdir+rtl/common rtl/pkg/bpdc_pkg.sv rtl/common/bpdc_ram_1r1w.sv \
                             rtl/common/bpdc_fifo_sync.sv rtl/common/bpdc_mul_pipe.sv \
                             rtl/aligner/bpdc_slot_delay.sv rtl/aligner/bpdc_slot_map.sv \
                             rtl/aligner/bpdc_slot_back.sv rtl/timer_wheel/bpdc_close_track.sv \
                             rtl/timer_wheel/bpdc_tmr_buckets.sv rtl/timer_wheel/bpdc_timer_wheel.sv \
                             dv/formal/sby/bpdc_timer_wheel_sva.sv dv/formal/sby/bpdc_tmr_delivery_sva.sv \
                             dv/unit/timer_wheel/bpdc_timer_wheel_tb.sv
UNIT_COV_TOP_timer_wheel  := bpdc_timer_wheel_tb
