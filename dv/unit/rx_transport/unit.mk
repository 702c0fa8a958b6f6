# =============================================================================
# unit.mk : receive transport unit test
# =============================================================================

UNIT_TESTS += test-rx_transport

RXT_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RXT_OUT    = $(BUILD)/unit/rx_transport
RXT_FILES := -I $(RXT_ROOT)/rtl/common -I $(RXT_ROOT)/dv/unit/rx_transport $(RXT_ROOT)/rtl/pkg/bpdc_pkg.sv \
             $(addprefix $(RXT_ROOT)/,rtl/common/bpdc_ram_1r1w.sv \
             rtl/common/bpdc_fifo_sync.sv \
             rtl/rx_transport/bpdc_rxt_pkg.sv \
             rtl/rx_transport/bpdc_rxt_rules.sv \
             rtl/rx_transport/bpdc_rxt_ctl_build.sv \
             rtl/rx_transport/bpdc_rx_transport.sv \
             dv/formal/sby/bpdc_rx_transport_sva.sv \
             dv/formal/sby/bpdc_nak_bound_sva.sv \
             dv/unit/rx_transport/bpdc_rx_transport_tb.sv \
             dv/unit/rx_transport/bpdc_rx_transport_probe_tb.sv \
             dv/unit/rx_transport/bpdc_rx_transport_model_tb.sv)
RXT_TB    := bpdc_rx_transport_tb
RXT_PROBE := bpdc_rx_transport_probe_tb
RXT_MODEL := bpdc_rx_transport_model_tb
RXT_LOGS  := w8_1.log w16_2.log w64_3.log w128_4.log s512_5.log rand_w64_6.log rand_w8_7.log \
             probe_s4_w8_8.log probe_s512_w128_9.log probe_rand_s16_w64_10.log \
             model_s16_w8_11.log model_s512_w128_12.log model_rand_s16_w64_13.log

# Every window end and the default, the largest stream count, then two runs
# from a random register state. The corner cases run at both ends of the
# stream count and the window, and once from a random register state, and so
# do the counterexamples of the protocol models.
.PHONY: test-rx_transport
test-rx_transport:
	@mkdir -p $(RXT_OUT) $(RESULTS)
	@cd $(RXT_OUT) && status=0; \
	$(call sim_run,$(RXT_FILES) -GWINDOW=8,$(RXT_TB),1) > w8_1.log 2>&1 || status=1; \
	$(call sim_run,$(RXT_FILES) -GWINDOW=16,$(RXT_TB),2) > w16_2.log 2>&1 || status=1; \
	$(call sim_run,$(RXT_FILES) -GWINDOW=64,$(RXT_TB),3) > w64_3.log 2>&1 || status=1; \
	$(call sim_run,$(RXT_FILES) -GWINDOW=128,$(RXT_TB),4) > w128_4.log 2>&1 || status=1; \
	$(call sim_run,$(RXT_FILES) -GWINDOW=64 -GNUM_STREAMS=512,$(RXT_TB),5) \
	  > s512_5.log 2>&1 || status=1; \
	$(call sim_run_rand,$(RXT_FILES) -GWINDOW=64,$(RXT_TB),6,bpdc_rx_transport) \
	  > rand_w64_6.log 2>&1 || status=1; \
	$(call sim_run_rand,$(RXT_FILES) -GWINDOW=8,$(RXT_TB),7,bpdc_rx_transport) \
	  > rand_w8_7.log 2>&1 || status=1; \
	$(call sim_run,$(RXT_FILES) -GNUM_STREAMS=4 -GWINDOW=8,$(RXT_PROBE),8) \
	  > probe_s4_w8_8.log 2>&1 || status=1; \
	$(call sim_run,$(RXT_FILES) -GNUM_STREAMS=512 -GWINDOW=128,$(RXT_PROBE),9) \
	  > probe_s512_w128_9.log 2>&1 || status=1; \
	$(call sim_run_rand,$(RXT_FILES) -GNUM_STREAMS=16 -GWINDOW=64,$(RXT_PROBE),10,bpdc_rx_transport) \
	  > probe_rand_s16_w64_10.log 2>&1 || status=1; \
	$(call sim_run,$(RXT_FILES) -GNUM_STREAMS=16 -GWINDOW=8,$(RXT_MODEL),11) \
	  > model_s16_w8_11.log 2>&1 || status=1; \
	$(call sim_run,$(RXT_FILES) -GNUM_STREAMS=512 -GWINDOW=128,$(RXT_MODEL),12) \
	  > model_s512_w128_12.log 2>&1 || status=1; \
	$(call sim_run_rand,$(RXT_FILES) -GNUM_STREAMS=16 -GWINDOW=64,$(RXT_MODEL),13,bpdc_rx_transport) \
	  > model_rand_s16_w64_13.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != $(words $(RXT_LOGS))) f += $(words $(RXT_LOGS)) - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(RXT_LOGS) > $(RESULTS)/test-rx_transport.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-rx_transport.log; \
	cat $(RESULTS)/test-rx_transport.log; \
	exit $$status
