# =============================================================================
# unit.mk : transmit path unit test
# =============================================================================

TX_PATH_DIR  := dv/unit/tx_path
TX_PATH_OUT  := $(BUILD)/unit/tx_path
TX_PATH_SRCS := +incdir+rtl/common rtl/pkg/bpdc_pkg.sv \
                rtl/common/bpdc_sync.sv rtl/common/bpdc_fifo_sync.sv \
                rtl/common/bpdc_fifo_async.sv rtl/common/bpdc_ram_1r1w.sv \
                rtl/tx_path/bpdc_tx_csum_acc.sv rtl/tx_path/bpdc_tx_reader.sv \
                rtl/tx_path/bpdc_tx_segbuf.sv rtl/tx_path/bpdc_tx_settle.sv \
                rtl/tx_path/bpdc_tx_sealbuf.sv \
                rtl/tx_path/bpdc_tx_ctlbuf.sv rtl/tx_path/bpdc_tx_framer.sv \
                rtl/tx_path/bpdc_tx_len_verdict.sv rtl/tx_path/bpdc_tx_sched.sv \
                rtl/tx_path/bpdc_tx_mac_side.sv \
                rtl/tx_path/bpdc_tx_path.sv $(TX_PATH_DIR)/bpdc_tx_path_tb.sv

UNIT_TESTS += test-tx_path

.PHONY: test-tx_path
test-tx_path:
	mkdir -p $(TX_PATH_OUT)
	@status=0; \
	$(call sim_run,$(TX_PATH_SRCS),bpdc_tx_path_tb,1) > $(TX_PATH_OUT)/sim.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_PATH_OUT)/sim.log || echo 'no result'; \
	$(call sim_run_rand,$(TX_PATH_SRCS),bpdc_tx_path_tb,5,bpdc_tx_path) > $(TX_PATH_OUT)/sim_rand.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_PATH_OUT)/sim_rand.log || echo 'no result'; \
	mkdir -p $(RESULTS); \
	cd $(TX_PATH_OUT) && awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 2) f += 2 - n; printf "%d passed, %d failed\n", p, f }' \
	  sim.log sim_rand.log > $(RESULTS)/test-tx_path.log; \
	echo "exit $$status" >> $(RESULTS)/test-tx_path.log; \
	exit $$status
