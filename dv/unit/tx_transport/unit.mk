# =============================================================================
# unit.mk : transmit transport unit test
# =============================================================================

TX_TRANSPORT_DIR  := dv/unit/tx_transport
TX_TRANSPORT_OUT  := $(BUILD)/unit/tx_transport
TX_TRANSPORT_SRCS := +incdir+rtl/common rtl/pkg/bpdc_pkg.sv \
                     rtl/tx_transport/bpdc_tx_transport.sv \
                     $(TX_TRANSPORT_DIR)/tb_tx_transport.sv \
                     $(TX_TRANSPORT_DIR)/tb_tx_transport_model.sv

UNIT_TESTS += test-tx_transport

.PHONY: test-tx_transport
test-tx_transport:
	mkdir -p $(TX_TRANSPORT_OUT)
	@status=0; \
	$(call sim_run,$(TX_TRANSPORT_SRCS),tb_tx_transport,1) > $(TX_TRANSPORT_OUT)/sim.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim.log || echo 'no result'; \
	$(call sim_run_rand,$(TX_TRANSPORT_SRCS) -GWINDOW=128,tb_tx_transport,7,bpdc_tx_transport) > $(TX_TRANSPORT_OUT)/sim_rand.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim_rand.log || echo 'no result'; \
	$(call sim_run,$(TX_TRANSPORT_SRCS) -GWINDOW=8,tb_tx_transport,3) > $(TX_TRANSPORT_OUT)/sim_w8.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim_w8.log || echo 'no result'; \
	$(call sim_run,$(TX_TRANSPORT_SRCS),tb_tx_transport_model,4) > $(TX_TRANSPORT_OUT)/model.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/model.log || echo 'no result'; \
	$(call sim_run,$(TX_TRANSPORT_SRCS) -GWINDOW=8,tb_tx_transport_model,5) > $(TX_TRANSPORT_OUT)/model_w8.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/model_w8.log || echo 'no result'; \
	mkdir -p $(RESULTS); \
	cd $(TX_TRANSPORT_OUT) && awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 5) f += 5 - n; printf "%d passed, %d failed\n", p, f }' \
	  sim.log sim_rand.log sim_w8.log model.log model_w8.log > $(RESULTS)/test-tx_transport.log; \
	echo "exit $$status" >> $(RESULTS)/test-tx_transport.log; \
	exit $$status
