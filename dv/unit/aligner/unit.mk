# =============================================================================
# unit.mk : aligner and slot mapping unit tests
# =============================================================================

UNIT_TESTS += test-aligner

ALIGNER_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
ALIGNER_OUT    = $(BUILD)/unit/aligner
ALIGNER_FLAGS := -I $(ALIGNER_ROOT)/rtl/common $(ALIGNER_ROOT)/rtl/pkg/bpdc_pkg.sv

ALIGNER_MAP   := $(ALIGNER_FLAGS) $(addprefix $(ALIGNER_ROOT)/,rtl/common/bpdc_mul_pipe.sv \
                 rtl/aligner/bpdc_slot_delay.sv rtl/aligner/bpdc_slot_map.sv \
                 dv/unit/aligner/bpdc_slot_map_tb.sv)
ALIGNER_FULL  := $(ALIGNER_FLAGS) $(addprefix $(ALIGNER_ROOT)/,rtl/aligner/bpdc_aligner_pkg.sv \
                 rtl/common/bpdc_ram_1r1w.sv \
                 rtl/common/bpdc_fifo_sync.sv rtl/common/bpdc_mul_pipe.sv \
                 rtl/aligner/bpdc_slot_delay.sv rtl/aligner/bpdc_slot_map.sv \
                 rtl/aligner/bpdc_slot_back.sv rtl/aligner/bpdc_aligner_walk.sv \
                 rtl/aligner/bpdc_aligner_gap.sv rtl/aligner/bpdc_aligner_intake.sv \
                 rtl/aligner/bpdc_aligner_horizon.sv rtl/aligner/bpdc_aligner_refs.sv \
                 rtl/aligner/bpdc_aligner_walks.sv rtl/aligner/bpdc_aligner_store.sv \
                 rtl/aligner/bpdc_aligner_table.sv rtl/aligner/bpdc_aligner.sv \
                 rtl/timer_wheel/bpdc_close_track.sv rtl/timer_wheel/bpdc_tmr_buckets.sv \
                 rtl/timer_wheel/bpdc_timer_wheel.sv dv/unit/aligner/bpdc_aligner_tb.sv)
ALIGNER_FAST  := -G Rate=240 -G Deadline=3000 -G Horizon=11000 -G Future=6000 -G Tolerance=300 \
                 -G Dests=1
ALIGNER_SLOW  := -G Rate=10 -G Deadline=20000 -G Horizon=100000 -G Future=50000 -G Tolerance=1000 \
                 -G NumStreams=64 -G Mtu=9000
ALIGNER_PAUSE := -G NumStreams=64 -G Horizon=43500 -G Mtu=496 -G Quiet=12000 -G WantPasses=1
ALIGNER_LOGS  := map_1.log map_2.log map_rand_3.log aligner_1.log aligner_2.log \
                 aligner_s4_3.log aligner_s512_4.log aligner_r240_5.log \
                 aligner_r10_8.log aligner_pause_9.log aligner_rand_6.log \
                 aligner_table_rand_7.log

# Each run writes its own log, and the target log holds the totals
.PHONY: test-aligner
test-aligner:
	@mkdir -p $(ALIGNER_OUT) $(RESULTS)
	@cd $(ALIGNER_OUT) && status=0; \
	$(call sim_run,$(ALIGNER_MAP),bpdc_slot_map_tb,1) > map_1.log 2>&1 || status=1; \
	$(call sim_run,$(ALIGNER_MAP),bpdc_slot_map_tb,2) > map_2.log 2>&1 || status=1; \
	$(call sim_run_rand,$(ALIGNER_MAP),bpdc_slot_map_tb,3,bpdc_slot_map) \
	  > map_rand_3.log 2>&1 || status=1; \
	$(call sim_run,$(ALIGNER_FULL),bpdc_aligner_tb,1) > aligner_1.log 2>&1 || status=1; \
	$(call sim_run,$(ALIGNER_FULL),bpdc_aligner_tb,2) > aligner_2.log 2>&1 || status=1; \
	$(call sim_run,$(ALIGNER_FULL) -G NumStreams=4,bpdc_aligner_tb,3) \
	  > aligner_s4_3.log 2>&1 || status=1; \
	$(call sim_run,$(ALIGNER_FULL) -G NumStreams=512,bpdc_aligner_tb,4) \
	  > aligner_s512_4.log 2>&1 || status=1; \
	$(call sim_run,$(ALIGNER_FULL) $(ALIGNER_FAST),bpdc_aligner_tb,5) \
	  > aligner_r240_5.log 2>&1 || status=1; \
	$(call sim_run,$(ALIGNER_FULL) $(ALIGNER_SLOW),bpdc_aligner_tb,8) \
	  > aligner_r10_8.log 2>&1 || status=1; \
	$(call sim_run,$(ALIGNER_FULL) $(ALIGNER_PAUSE),bpdc_aligner_tb,9) \
	  > aligner_pause_9.log 2>&1 || status=1; \
	$(call sim_run_rand,$(ALIGNER_FULL),bpdc_aligner_tb,6,bpdc_aligner) \
	  > aligner_rand_6.log 2>&1 || status=1; \
	$(call sim_run_rand,$(ALIGNER_FULL),bpdc_aligner_tb,7,bpdc_aligner_table) \
	  > aligner_table_rand_7.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 12) f += 12 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(ALIGNER_LOGS) > $(RESULTS)/test-aligner.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-aligner.log; \
	cat $(RESULTS)/test-aligner.log; \
	exit $$status

# Coverage run of the aligner testbench at its default parameters
UNIT_COV_SRCS_aligner := +incdir+rtl/common $(subst $(ALIGNER_ROOT)/,,$(filter %.sv,$(ALIGNER_FULL)))
UNIT_COV_TOP_aligner  := bpdc_aligner_tb
