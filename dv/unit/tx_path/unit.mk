# =============================================================================
# unit.mk : transmit path unit test
# =============================================================================

TX_PATH_DIR  := dv/unit/tx_path
TX_PATH_OUT  := $(BUILD)/unit/tx_path
TX_PATH_SRCS := +incdir+rtl/common +incdir+$(TX_PATH_DIR) rtl/pkg/bpdc_pkg.sv \
                rtl/common/bpdc_sync.sv rtl/common/bpdc_fifo_sync.sv \
                rtl/common/bpdc_fifo_async.sv rtl/common/bpdc_ram_1r1w.sv \
                rtl/tx_path/bpdc_tx_csum_acc.sv rtl/tx_path/bpdc_tx_reader.sv \
                rtl/tx_path/bpdc_tx_segbuf.sv rtl/tx_path/bpdc_tx_settle.sv \
                rtl/tx_path/bpdc_tx_sealbuf.sv \
                rtl/tx_path/bpdc_tx_ctlbuf.sv rtl/tx_path/bpdc_tx_framer.sv \
                rtl/tx_path/bpdc_tx_len_verdict.sv rtl/tx_path/bpdc_tx_sched.sv \
                rtl/tx_path/bpdc_tx_mac_side.sv \
                rtl/tx_path/bpdc_tx_path.sv $(TX_PATH_DIR)/bpdc_tx_path_tb.sv

# Reset sweeps against the MAC side, behind the reset synchronizers of the
# top, from a random start state in both simulators
TX_ABORT_SRCS := $(filter-out $(TX_PATH_DIR)/bpdc_tx_path_tb.sv,$(TX_PATH_SRCS)) \
                 rtl/common/bpdc_rst_sync.sv rtl/common/bpdc_rst_stage.sv \
                 $(TX_PATH_DIR)/bpdc_tx_abort_tb.sv
TX_ABORT_RAND := bpdc_tx_path bpdc_rst_sync bpdc_rst_stage
TX_ABORT_VL   := $(TX_PATH_OUT)/verilator/Vtb
TX_ABORT_VL_FLAGS := --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
                     --timescale 1ns/1ps -CFLAGS -O1 -j 2 --top-module bpdc_tx_abort_tb

$(TX_ABORT_VL): $(filter-out +incdir+%,$(TX_ABORT_SRCS)) rtl/common/bpdc_assert.svh \
                $(TX_PATH_DIR)/bpdc_tx_host_harness.svh $(TX_PATH_DIR)/unit.mk
	mkdir -p $(dir $@)
	$(VERILATOR) $(TX_ABORT_VL_FLAGS) $(TX_ABORT_SRCS) --Mdir $(dir $@)obj -o $@ \
	  > $(dir $@)build.log 2>&1 || { tail -40 $(dir $@)build.log; exit 1; }

UNIT_TESTS += test-tx_path

.PHONY: test-tx_path
test-tx_path: $(TX_ABORT_VL)
	mkdir -p $(TX_PATH_OUT)
	@status=0; \
	$(call sim_run,$(TX_PATH_SRCS),bpdc_tx_path_tb,1) > $(TX_PATH_OUT)/sim.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_PATH_OUT)/sim.log || echo 'no result'; \
	$(call sim_run_rand,$(TX_PATH_SRCS),bpdc_tx_path_tb,5,bpdc_tx_path) > $(TX_PATH_OUT)/sim_rand.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_PATH_OUT)/sim_rand.log || echo 'no result'; \
	$(call sim_run,$(TX_ABORT_SRCS) +seed=1,bpdc_tx_abort_tb,1) > $(TX_PATH_OUT)/abort.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_PATH_OUT)/abort.log || echo 'no result'; \
	$(call sim_run_rand_each,$(TX_ABORT_SRCS) +seed=2 +sweeps=2,bpdc_tx_abort_tb,2,$(TX_ABORT_RAND)) \
	  > $(TX_PATH_OUT)/abort_rand.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_PATH_OUT)/abort_rand.log || echo 'no result'; \
	$(TX_ABORT_VL) +verilator+rand+reset+2 +verilator+seed+3 +verilator+error+limit+10000 +seed=3 \
	  +sweeps=4 > $(TX_PATH_OUT)/abort_vl.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_PATH_OUT)/abort_vl.log || echo 'no result'; \
	mkdir -p $(RESULTS); \
	cd $(TX_PATH_OUT) && awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 5) f += 5 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  sim.log sim_rand.log abort.log abort_rand.log abort_vl.log > $(RESULTS)/test-tx_path.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-tx_path.log; \
	exit $$status

# The reset sweeps reach the MAC side's abort cover points, which the gate reads
UNIT_COV_SRCS_tx_path := $(TX_ABORT_SRCS)
UNIT_COV_TOP_tx_path  := bpdc_tx_abort_tb
