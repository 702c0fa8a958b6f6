# =============================================================================
# unit.mk : control unit tests
# =============================================================================

UNIT_TESTS += test-ctrl

CTRL_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
CTRL_OUT    = $(BUILD)/unit/ctrl
CTRL_FILES := -I $(CTRL_ROOT)/rtl/common $(addprefix $(CTRL_ROOT)/,rtl/pkg/bpdc_pkg.sv \
              rtl/common/bpdc_ram_1r1w.sv rtl/common/bpdc_fifo_sync.sv \
              rtl/ctrl/bpdc_ctrl_cfg.sv rtl/ctrl/bpdc_ctrl_stream.sv rtl/ctrl/bpdc_ctrl_time.sv \
              rtl/ctrl/bpdc_ctrl_events.sv rtl/ctrl/bpdc_ctrl_host_rx.sv \
              rtl/ctrl/bpdc_ctrl_host_tx.sv rtl/ctrl/bpdc_ctrl_slot_ticks.sv rtl/ctrl/bpdc_ctrl.sv dv/unit/ctrl/bpdc_ctrl_tb.sv)

# Build sizes: largest, proof, smallest window and a middle size
CTRL_MAX   := $(CTRL_FILES)
CTRL_PROOF := $(CTRL_FILES) -G NUM_STREAMS=4 -G WINDOW=8 -G NUM_RECORDS=16 -G NUM_PHASORS=4
CTRL_MIN   := $(CTRL_FILES) -G NUM_STREAMS=16 -G WINDOW=16 -G NUM_RECORDS=1024 -G NUM_PHASORS=4
CTRL_MID   := $(CTRL_FILES) -G NUM_STREAMS=64 -G WINDOW=128 -G NUM_RECORDS=1024

CTRL_LOGS  := max_1.log proof_2.log min_3.log mid_4.log rand_5.log rand_6.log

# Each run writes its own log, and the target log holds the totals
.PHONY: test-ctrl
test-ctrl:
	@mkdir -p $(CTRL_OUT) $(RESULTS)
	@cd $(CTRL_OUT) && status=0; \
	$(call sim_run,$(CTRL_MAX),bpdc_ctrl_tb,1) > max_1.log 2>&1 || status=1; \
	$(call sim_run,$(CTRL_PROOF),bpdc_ctrl_tb,2) > proof_2.log 2>&1 || status=1; \
	$(call sim_run,$(CTRL_MIN),bpdc_ctrl_tb,3) > min_3.log 2>&1 || status=1; \
	$(call sim_run,$(CTRL_MID),bpdc_ctrl_tb,4) > mid_4.log 2>&1 || status=1; \
	$(call sim_run_rand,$(CTRL_MAX),bpdc_ctrl_tb,5,bpdc_ctrl) > rand_5.log 2>&1 || status=1; \
	$(call sim_run_rand,$(CTRL_PROOF),bpdc_ctrl_tb,6,bpdc_ctrl) > rand_6.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 6) f += 6 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(CTRL_LOGS) > $(RESULTS)/test-ctrl.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-ctrl.log; \
	cat $(RESULTS)/test-ctrl.log; \
	exit $$status
