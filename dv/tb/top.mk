# =============================================================================
# top.mk : top-level tests in the simulator
# =============================================================================

TOP_BUILD    := $(BUILD)/top
TOP_FILELIST ?= rtl/bpdc_default.f
TOP_PEER     := $(ROOT)/dv/model/bpdc_peer.py
TOP_SEED     ?= 1

# Small build for simulation speed; the ends of the ranges run in the long set
TOP_PARAMS ?= -GNUM_STREAMS=16 -GWINDOW=64 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
              -GRETX_BYTES=65536 -GTX_ENTRIES=128

# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------

TOP_CASES := bringup align_hold ingress_ip checksums mac_errors clear_refused nak_resend \
             host_rx host_tx slot_map late_past duplicates stream_drain slot_rules \
             dest_ip6 backpressure reset_core reset_mac phc_step seq_wrap \
             epoch_change replay latency lossy ptp_time sealed line_rate

TOP_SETTLED_CASES := settled_frames recovery ecc_poison nak_replay lost_acks dest_stops_acking \
                     ring_full table_full abandon_giveup epoch_renewal reset_core_settled \
                     reset_mac_settled close_coincide watchdog_loss window_horizon outage_512 \
                     ack_epoch

TOP_CASES += $(TOP_SETTLED_CASES)

TOP_LONG_CASES := slot_map_full

# The line-rate test runs over the full stream count
top-line_rate: TOP_PARAMS = -GNUM_STREAMS=512 -GWINDOW=64 -GNUM_RECORDS=16384 -GNUM_PHASORS=12 \
                            -GRETX_BYTES=65536 -GTX_ENTRIES=128

# All streams recover after an outage at the full stream count
top-outage_512: TOP_PARAMS = -GNUM_STREAMS=512 -GWINDOW=64 -GNUM_RECORDS=16384 -GNUM_PHASORS=12 \
                             -GRETX_BYTES=65536 -GTX_ENTRIES=128

# 1,550 slots of 20 us at 32 streams run past the default watchdog
top-recovery_long: TOP_EXTRA = +max_cycles=40000000
top-recovery_long: TOP_PARAMS = -GNUM_STREAMS=32 -GWINDOW=64 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                                -GRETX_BYTES=65536 -GTX_ENTRIES=128

# The receive window against the horizon needs the smallest window
top-window_horizon: TOP_PARAMS = -GNUM_STREAMS=16 -GWINDOW=16 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                                 -GRETX_BYTES=65536 -GTX_ENTRIES=128

# The retransmit property of the transmit transport is bound into every run
TOP_SOURCES = --timescale 1ps/1ps -Irtl/common -f $(TOP_FILELIST) \
              dv/formal/sby/bpdc_tx_transport_sva.sv dv/tb/bpdc_tb.sv dv/tb/bpdc_bridge.c

# $(call TOP_PLUSARGS,TEST,DIR): the capture of TEST goes to DIR
TOP_PLUSARGS = +test=$(1) +peer=$(TOP_PEER) +pcap=$(2)/$(1).pcap +seed=$(TOP_SEED) $(TOP_EXTRA)

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

.PHONY: test-top test-top-long

# Each log ends with the test's own result line and the exit status; the
# summary judges them, so a failing test does not stop the others.
top-model:
	@mkdir -p $(TOP_BUILD)
	@PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/tests/bpdc_selftest.py > $(TOP_BUILD)/top-model.log 2>&1; \
	  echo "exit $$?" >> $(TOP_BUILD)/top-model.log

top-%:
	@mkdir -p $(TOP_BUILD)
	@echo "top $*"
	@$(call sim_run_rand,$(TOP_SOURCES) $(TOP_PARAMS) $(call TOP_PLUSARGS,$*,$(TOP_BUILD)),bpdc_tb,$(TOP_SEED),bpdc_top) \
	  > $(TOP_BUILD)/top-$*.log 2>&1; echo "exit $$?" >> $(TOP_BUILD)/top-$*.log

test-top: top-model $(addprefix top-,$(TOP_CASES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) top-model $(addprefix top-,$(TOP_CASES)) \
	  > $(RESULTS)/test-top.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-top.log
	@cat $(RESULTS)/test-top.log

test-top-long: $(addprefix top-,$(TOP_LONG_CASES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) $(addprefix top-,$(TOP_LONG_CASES)) \
	  > $(RESULTS)/test-top-long.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-top-long.log
	@cat $(RESULTS)/test-top-long.log

# The recovery target over at least 2,000 lost records, outside CI
test-recovery: top-recovery_long
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) top-recovery_long \
	  > $(RESULTS)/test-recovery.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-recovery.log
	@grep -h 'recovery:' $(TOP_BUILD)/top-recovery_long.log || true
	@cat $(RESULTS)/test-recovery.log

TOP_TESTS += test-top

include dv/tb/verilator.mk
