# =============================================================================
# top.mk : top-level tests in the simulator
# =============================================================================

TOP_BUILD    := $(BUILD)/top
TOP_FILELIST ?= rtl/bpdc_default.f
TOP_PEER     := $(ROOT)/dv/model/bpdc_peer.py
TOP_SEED     ?= 1

# Small build for simulation speed. The ends of the ranges run in test-top-ends.
TOP_PARAMS ?= -GNUM_STREAMS=16 -GWINDOW=64 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
              -GRETX_BYTES=65536 -GTX_ENTRIES=128

# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------

TOP_CASES := bringup align_hold ingress_ip checksums mac_errors clear_refused nak_resend \
             host_rx host_tx slot_map late_past duplicates stream_drain slot_rules \
             dest_ip6 backpressure reset_core reset_mac phc_step seq_wrap \
             epoch_change replay latency wire_guard_short lossy ptp_time sealed line_rate \
             align_restart \
             phc_frac phc_adjust pps_out pps_capture egress_fifo \
             subst_extrap subst_extrap_long_gap subst_hold_toggle subst_poison \
             subst_latency subst_settled_interp \
             gcm_tamper gcm_replay gcm_replay_nak gcm_rekey_rx gcm_rekey_tx gcm_reset_packet \
             gcm_tx_no_key gcm_key_busy gcm_large gcm_jumbo gcm_rate_rekey \
             gcm_ack_no_key gcm_phase_regs gcm_cut_mac

TOP_SETTLED_CASES := settled_frames recovery ecc_poison nak_replay lost_acks dest_stops_acking \
                     ring_full table_full abandon_giveup epoch_renewal reset_core_settled \
                     reset_mac_settled close_coincide watchdog_loss window_horizon \
                     ack_epoch settled_no_key stream_drain_settled

TOP_RATE_CASES := line_rate_settled

TOP_COVER_TX_CASES := cover_tx_table cover_tx_ring cover_tx_both_rings cover_tx_host_share \
                      cover_tx_rt_overrun cover_tx_stalled_deadline

TOP_CASES += $(TOP_SETTLED_CASES) $(TOP_RATE_CASES) $(TOP_COVER_TX_CASES)

# Arrivals and writes at the slot closes; the full sweeps run in test-deadline
TOP_CASES += deadline_short deadline_variants_short
TOP_DEADLINE_CASES := deadline_sweep deadline_ahead deadline_variants

TOP_COVER_RX_CASES := rx_udp_zero rx_trailer rx_mac_cut host_rx_full sealed_short_runs \
                      rt_far_deadline stale_close close_backlog subst_reread late_frame \
                      records_full

TOP_CASES += $(TOP_COVER_RX_CASES)

# Core reset trains at a few spacings and over a held last beat; every
# spacing runs in test-reset-spacing
TOP_CASES += reset_spacing reset_held_last

# NAK order at the port, aligner restart with the ring full, held resends
TOP_CASES += nak_order align_sweep held_resends

# Arrival watchdog, seconds past 2^32 multiples, segment size past 69
# records and an epoch half the serial space away
TOP_CASES += watchdog_period watchdog_period_reset sec_wrap sec_wrap_low segment_cap \
             segment_cap_16000 epoch_half

# Leads with poisoned lead records, under egress load and with lead positions shifted
TOP_CASES += lead_poison lead_egress_load lead_shift

# Leads behind 69-record settled segments, and MTU writes inside settled walks
TOP_CASES += lead_settled_copies mtu_mid_walk

# Poisoned lead records of streams joining the lead, also behind an IPv6
# primary, of a stream whose cache entry was taken, and of a stream closed
# twice back to back
TOP_CASES += lead_join_poison lead_join_poison_ip6 lead_poison_outside lead_poison_takeover \
             lead_poison_back_to_back

# Control sequence order of acks and NAKs due together, also at the minimum build
TOP_CASES += ctl_seq_order ctl_seq_order_min

# Leads with draining streams before and between the lead streams
TOP_DRAIN_CASES := lead_drain_ahead lead_drain_ahead_ip6 lead_drain_between \
                   lead_drain_between_ip6
TOP_CASES += $(TOP_DRAIN_CASES)

# Leads and settled pace under egress load, one or two destinations
TOP_LOAD_CASES := lead_load_one_dest lead_load_long lead_load_one_dest_20 \
                  lead_load_two_dest lead_load_mtu576 lead_load_jumbo
TOP_CASES += $(TOP_LOAD_CASES)

# Settled close queue after a long PHC step, behind a stalled MAC and at a
# stop, the settled trail of 20 stations over 40 slots, and settled segments
# capped by a 10 us period
TOP_QUEUE_CASES := lead_queue_step settled_lag_reuse align_stop_queued lead_load_one_dest_20_long \
                   settled_cap_10us
TOP_CASES += $(TOP_QUEUE_CASES)

# The step test runs about 700,000 cycles and stops itself 20 periods into
# a hang, so a hang it misses ends here
top-lead_queue_step vl-lead_queue_step: TOP_EXTRA = +max_cycles=2000000

# The long load test and the settled cap test run 20 and 30 stations like
# the other load tests
top-lead_load_one_dest_20_long top-settled_cap_10us: TOP_PARAMS = $(TOP_PARAMS_STREAMS128)

# The 50-slot outage at 512 streams runs for about half an hour
TOP_LONG_CASES := slot_map_full outage_512

top-gcm_rate_rekey: TOP_PARAMS = -GNUM_STREAMS=512 -GWINDOW=64 -GNUM_RECORDS=16384 \
                                 -GNUM_PHASORS=12 -GRETX_BYTES=65536 -GTX_ENTRIES=128

# Segments of 69 records need more streams than the default build
top-gcm_jumbo: TOP_PARAMS = -GNUM_STREAMS=128 -GWINDOW=64 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                            -GRETX_BYTES=65536 -GTX_ENTRIES=128

# Segments of 69 records need more streams than the default build
top-lead_settled_copies top-mtu_mid_walk: TOP_PARAMS = $(TOP_PARAMS_STREAMS128)

# Segments capped at 69 records need 100 streams at a large MTU
top-segment_cap top-segment_cap_16000: TOP_PARAMS = -GNUM_STREAMS=128 -GWINDOW=64 \
                                                  -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                                                  -GRETX_BYTES=65536 -GTX_ENTRIES=128

# 60 draining streams before four lead streams need 64 streams
$(addprefix top-,$(TOP_DRAIN_CASES)): TOP_PARAMS = -GNUM_STREAMS=128 -GWINDOW=64 \
                                                 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                                                 -GRETX_BYTES=65536 -GTX_ENTRIES=128

# Every record held needs streams x (span + 2) to reach NUM_RECORDS, so the
# store is filled at 128 streams
TOP_PARAMS_STREAMS128 := -GNUM_STREAMS=128 -GWINDOW=64 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                         -GRETX_BYTES=65536 -GTX_ENTRIES=128
top-records_full: TOP_PARAMS = $(TOP_PARAMS_STREAMS128)

# The load tests run 11 to 113 stations
$(addprefix top-,$(TOP_LOAD_CASES)): TOP_PARAMS = $(TOP_PARAMS_STREAMS128)

# The line-rate test runs over the full stream count
top-line_rate: TOP_PARAMS = -GNUM_STREAMS=512 -GWINDOW=64 -GNUM_RECORDS=16384 -GNUM_PHASORS=12 \
                            -GRETX_BYTES=65536 -GTX_ENTRIES=128

# The sustained line-rate runs keep a whole settled frame of every stream in
# the ring, so they take the default ring and table sizes
TOP_RATE_PARAMS := -GNUM_STREAMS=512 -GWINDOW=64 -GNUM_RECORDS=16384 -GNUM_PHASORS=12 \
                   -GRETX_BYTES=524288 -GTX_ENTRIES=1024
top-line_rate_settled top-line_rate_long: TOP_PARAMS = $(TOP_RATE_PARAMS)

# All streams recover after an outage at the full stream count. A settled
# frame of 512 streams outruns the port by more than a 64 KiB ring holds, so
# the run takes the default sizes as well.
top-outage_512: TOP_PARAMS = $(TOP_RATE_PARAMS)

# -----------------------------------------------------------------------------
# Parameter ends
# -----------------------------------------------------------------------------

# One parameter at a time moves to an end of its range, the others stay at
# the sizes above. The small ends of the stream and record counts and the
# large end of the phasor count are the sizes above, so the default set
# covers them.
TOP_END_BASE := -GRETX_BYTES=65536 -GTX_ENTRIES=128
TOP_END_PARAMS_streams512   := -GNUM_STREAMS=512 -GWINDOW=64 -GNUM_RECORDS=16384 -GNUM_PHASORS=12
TOP_END_PARAMS_window16     := -GNUM_STREAMS=16 -GWINDOW=16 -GNUM_RECORDS=1024 -GNUM_PHASORS=12
TOP_END_PARAMS_window128    := -GNUM_STREAMS=16 -GWINDOW=128 -GNUM_RECORDS=1024 -GNUM_PHASORS=12
TOP_END_PARAMS_records16384 := -GNUM_STREAMS=16 -GWINDOW=64 -GNUM_RECORDS=16384 -GNUM_PHASORS=12
TOP_END_PARAMS_phasors4     := -GNUM_STREAMS=16 -GWINDOW=64 -GNUM_RECORDS=1024 -GNUM_PHASORS=4

# The tests enable 16 streams at every size, except those named below at
# 512 streams, which enable every stream in a longer time base. slot_map over
# every stream runs for about six minutes, so it is in the long set as
# slot_map_all.
TOP_ENDS := streams512 window16 window128 records16384 phasors4

TOP_END_CASES := bringup reset_core reset_mac seq_wrap epoch_change replay
TOP_END_CASES_streams512 := $(TOP_END_CASES) slot_map latency

TOP_END_ALL_STREAMS := bringup latency reset_core reset_mac slot_map_all
$(addprefix topend-streams512-,$(TOP_END_ALL_STREAMS)): export BPDC_ALL_STREAMS = 1
TOP_END_LONG := topend-streams512-slot_map_all

top_end_cases = $(or $(TOP_END_CASES_$(1)),$(TOP_END_CASES))
TOP_END_TARGETS := $(foreach end,$(TOP_ENDS),$(addprefix topend-$(end)-,$(call top_end_cases,$(end))))


# The CI recovery run takes the long run's build, so 160 slots lose about
# 200 records
top-recovery: TOP_PARAMS = -GNUM_STREAMS=32 -GWINDOW=64 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                           -GRETX_BYTES=65536 -GTX_ENTRIES=128

# 1,550 slots or more of 20 us at 32 streams run past the default watchdog
top-recovery_long: TOP_EXTRA = +max_cycles=40000000
top-recovery_long: TOP_PARAMS = -GNUM_STREAMS=32 -GWINDOW=64 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                                -GRETX_BYTES=65536 -GTX_ENTRIES=128

# The smallest legal size of every parameter
top-ctl_seq_order_min: TOP_PARAMS = -GNUM_STREAMS=16 -GWINDOW=16 -GNUM_RECORDS=1024 \
                                    -GNUM_PHASORS=4 -GRETX_BYTES=65536 -GTX_ENTRIES=128

# The receive window against the horizon needs the smallest window
top-window_horizon: TOP_PARAMS = -GNUM_STREAMS=16 -GWINDOW=16 -GNUM_RECORDS=1024 -GNUM_PHASORS=12 \
                                 -GRETX_BYTES=65536 -GTX_ENTRIES=128

# The retransmit properties of the transmit transport, the NAK bound and the
# timer delivery bound are bound into every run
TOP_SOURCES = --timescale 1ps/1ps -Irtl/common -f $(TOP_FILELIST) \
              dv/formal/sby/bpdc_tx_transport_sva.sv dv/formal/sby/bpdc_tx_retx_sva.sv \
              dv/formal/sby/bpdc_nak_bound_sva.sv dv/formal/sby/bpdc_tmr_delivery_sva.sv \
              dv/tb/bpdc_tb.sv dv/tb/bpdc_bridge.c

# $(call TOP_PLUSARGS,TEST,DIR): the capture of TEST goes to DIR
TOP_PLUSARGS = +test=$(1) +peer=$(TOP_PEER) +pcap=$(2)/$(1).pcap +seed=$(TOP_SEED) $(TOP_EXTRA)

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

.PHONY: test-top test-top-long test-top-ends test-top-x

test-top test-top-long test-top-ends test-top-x test-deadline test-recovery test-reset-spacing \
test-line-rate-long test-top-rand: SUMMARIZED := 1

# Each log ends with the test's own result line and the exit status. A run
# alone fails make when its log fails. Under a test-* target the summary
# judges the logs, so a failing test does not stop the others.
top-model:
	@mkdir -p $(TOP_BUILD)
	@PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/tests/bpdc_selftest.py > $(TOP_BUILD)/top-model.log 2>&1; \
	  echo "exit $$?" >> $(TOP_BUILD)/top-model.log
	@$(call run_status,$(TOP_BUILD)/top-model.log,top-model)

top-%:
	@mkdir -p $(TOP_BUILD)
	@echo "top $*"
	@$(call sim_run_rand,$(TOP_SOURCES) $(TOP_PARAMS) $(call TOP_PLUSARGS,$*,$(TOP_BUILD)),bpdc_tb,$(TOP_SEED),bpdc_top) \
	  > $(TOP_BUILD)/top-$*.log 2>&1; echo "exit $$?" >> $(TOP_BUILD)/top-$*.log
	@$(call run_status,$(TOP_BUILD)/top-$*.log,top-$*)

# From X: the same cases in four states with no random start, so a reset
# that leaves a control flop unknown fires the assertions
TOP_X_CASES := bringup reset_core settled_frames

top-x-%:
	@mkdir -p $(TOP_BUILD)/x
	@echo "top $* from X"
	@$(call sim_run,$(TOP_SOURCES) $(TOP_PARAMS) $(call TOP_PLUSARGS,$*,$(TOP_BUILD)/x),bpdc_tb,$(TOP_SEED)) \
	  > $(TOP_BUILD)/top-x-$*.log 2>&1; echo "exit $$?" >> $(TOP_BUILD)/top-x-$*.log
	@$(call run_status,$(TOP_BUILD)/top-x-$*.log,top-x-$*)

test-top-x: $(addprefix top-x-,$(TOP_X_CASES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) $(addprefix top-x-,$(TOP_X_CASES)) \
	  > $(RESULTS)/test-top-x.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-top-x.log
	@cat $(RESULTS)/test-top-x.log

test-top: top-model $(addprefix top-,$(TOP_CASES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) top-model $(addprefix top-,$(TOP_CASES)) \
	  > $(RESULTS)/test-top.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-top.log
	@cat $(RESULTS)/test-top.log

# topend-END-CASE: CASE with the sizes of END
topend-%: end = $(word 1,$(subst -, ,$*))
topend-%: case = $(word 2,$(subst -, ,$*))
topend-%:
	@mkdir -p $(TOP_BUILD)/ends/$(end)
	@echo "top $(case) at $(end)"
	@$(call sim_run_rand,$(TOP_SOURCES) $(TOP_END_PARAMS_$(end)) $(TOP_END_BASE) \
	  $(call TOP_PLUSARGS,$(case),$(TOP_BUILD)/ends/$(end)),bpdc_tb,$(TOP_SEED),bpdc_top) \
	  > $(TOP_BUILD)/ends/topend-$*.log 2>&1; echo "exit $$?" >> $(TOP_BUILD)/ends/topend-$*.log
	@$(call run_status,$(TOP_BUILD)/ends/topend-$*.log,topend-$*)

test-top-ends: $(TOP_END_TARGETS)
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD)/ends $(TOP_END_TARGETS) \
	  > $(RESULTS)/test-top-ends.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-top-ends.log
	@cat $(RESULTS)/test-top-ends.log

test-top-long: $(addprefix top-,$(TOP_LONG_CASES)) $(TOP_END_LONG)
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) $(addprefix top-,$(TOP_LONG_CASES)) \
	  $(addprefix ends/,$(TOP_END_LONG)) \
	  > $(RESULTS)/test-top-long.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-top-long.log
	@cat $(RESULTS)/test-top-long.log

# The full sweeps at the slot closes, outside CI
.PHONY: test-deadline
test-deadline: $(addprefix top-,$(TOP_DEADLINE_CASES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) $(addprefix top-,$(TOP_DEADLINE_CASES)) \
	  > $(RESULTS)/test-deadline.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-deadline.log
	@grep -h 'offsets' $(addprefix $(TOP_BUILD)/top-,$(addsuffix .log,$(TOP_DEADLINE_CASES))) \
	  | sort -u || true
	@cat $(RESULTS)/test-deadline.log

# -----------------------------------------------------------------------------
# Lead latency over several seeds
# -----------------------------------------------------------------------------

# Each seed moves the clock phases and the random start state. The summary
# gives the range of each destination over every seed against the limit.
TOP_LATENCY_SEEDS ?= 1 2 3 4 5

.PHONY: top-latency-seeds
top-latency-seeds:
	@mkdir -p $(TOP_BUILD) $(RESULTS)
	@for seed in $(TOP_LATENCY_SEEDS); do \
	  echo "top latency seed $$seed"; \
	  $(call sim_run_rand,$(TOP_SOURCES) $(TOP_PARAMS) +test=latency +peer=$(TOP_PEER) \
	    +pcap=$(TOP_BUILD)/latency-seed$$seed.pcap +seed=$$seed,bpdc_tb,$$seed,bpdc_top) \
	    > $(TOP_BUILD)/top-latency-seed$$seed.log 2>&1; \
	  echo "exit $$?" >> $(TOP_BUILD)/top-latency-seed$$seed.log; \
	done
	@awk '/lead latency .* to .* core cycles/ { d = $$3; lo = $$6; hi = $$8; \
	    if (!(d in min) || lo < min[d]) min[d] = lo; if (!(d in max) || hi > max[d]) max[d] = hi } \
	  /^[0-9]+ passed, [0-9]+ failed/ { runs++; if ($$3 != 0) failed[FILENAME] = 1 } \
	  /^exit [0-9]+$$/ { if ($$2 != 0) failed[FILENAME] = 1 } \
	  END { for (f in failed) bad++; \
	        for (d = 0; d < 2; d++) { \
	          if (!(d in max)) { printf "dest %d: no latency measured\n", d; bad++ } \
	          else printf "dest %d lead latency %d to %d core cycles over %d seeds (limit 480)\n", \
	            d, min[d], max[d], runs; \
	          if (max[d] > 480) bad++ } \
	        if (runs != n) bad += n - runs; \
	        printf "%d passed, %d failed\n", runs - (bad > runs ? runs : bad), bad; exit bad != 0 }' \
	  n=$(words $(TOP_LATENCY_SEEDS)) \
	  $(addprefix $(TOP_BUILD)/top-latency-seed,$(addsuffix .log,$(TOP_LATENCY_SEEDS))) \
	  > $(RESULTS)/top-latency-seeds.log; status=$$?; \
	  cat $(RESULTS)/top-latency-seeds.log; exit $$status

# The recovery target over at least 2,000 lost records, outside CI
test-recovery: top-recovery_long
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) top-recovery_long \
	  > $(RESULTS)/test-recovery.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-recovery.log
	@grep -h 'recovery:' $(TOP_BUILD)/top-recovery_long.log || true
	@cat $(RESULTS)/test-recovery.log

# Core reset trains at every spacing from 1 to 40 cycles, in the simulator
# and under Verilator, outside CI
.PHONY: test-reset-spacing
test-reset-spacing: top-reset_spacing_full vl-reset_spacing_full
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) top-reset_spacing_full verilator/vl-reset_spacing_full \
	  > $(RESULTS)/test-reset-spacing.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-reset-spacing.log
	@cat $(RESULTS)/test-reset-spacing.log

# Ten slots of line-rate bursts with the settled stream, outside CI
.PHONY: test-line-rate-long
test-line-rate-long: top-line_rate_long
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD) top-line_rate_long \
	  > $(RESULTS)/test-line-rate-long.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-line-rate-long.log
	@grep -h 'line_rate_long\]' $(TOP_BUILD)/top-line_rate_long.log || true
	@cat $(RESULTS)/test-line-rate-long.log

# -----------------------------------------------------------------------------
# Random start state over several seeds
# -----------------------------------------------------------------------------

# Each seed gives the top's registers a new random start state and the
# clocks new phases. The same cases run under Verilator with random
# variables (verilator.mk). Outside CI.
TOP_RAND_CASES ?= bringup reset_core reset_mac settled_frames latency host_tx
TOP_RAND_SEEDS ?= 1 2 3 4 5 6
TOP_RAND_NAMES := $(foreach seed,$(TOP_RAND_SEEDS),$(addprefix seed$(seed)-,$(TOP_RAND_CASES)))

# toprand-seedN-CASE: CASE at seed N
toprand-%: seed = $(patsubst seed%,%,$(word 1,$(subst -, ,$*)))
toprand-%: case = $(word 2,$(subst -, ,$*))
toprand-%:
	@mkdir -p $(TOP_BUILD)/rand
	@echo "top $(case) at seed $(seed)"
	@$(call sim_run_rand,$(TOP_SOURCES) $(TOP_PARAMS) +test=$(case) +peer=$(TOP_PEER) \
	  +pcap=$(TOP_BUILD)/rand/$*.pcap +seed=$(seed),bpdc_tb,$(seed),bpdc_top) \
	  > $(TOP_BUILD)/rand/toprand-$*.log 2>&1; echo "exit $$?" >> $(TOP_BUILD)/rand/toprand-$*.log
	@$(call run_status,$(TOP_BUILD)/rand/toprand-$*.log,toprand-$*)

.PHONY: test-top-rand
test-top-rand: $(addprefix toprand-,$(TOP_RAND_NAMES)) $(addprefix vlrand-,$(TOP_RAND_NAMES))
	@mkdir -p $(RESULTS)
	@$(PYTHON) scripts/summarize.py $(TOP_BUILD)/rand $(addprefix toprand-,$(TOP_RAND_NAMES)) \
	  $(addprefix vlrand-,$(TOP_RAND_NAMES)) \
	  > $(RESULTS)/test-top-rand.log 2>&1; echo "exit $$?" >> $(RESULTS)/test-top-rand.log
	@cat $(RESULTS)/test-top-rand.log

TOP_TESTS += test-top test-top-ends test-top-x

include dv/tb/verilator.mk
