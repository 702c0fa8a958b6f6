# =============================================================================
# unit.mk : transmit transport unit test
# =============================================================================

TX_TRANSPORT_DIR  := dv/unit/tx_transport
TX_TRANSPORT_OUT  := $(BUILD)/unit/tx_transport
TX_RETX_PARTS     := rtl/tx_transport/bpdc_tx_retx_epoch.sv rtl/tx_transport/bpdc_tx_retx_walk.sv \
                     rtl/tx_transport/bpdc_tx_retx_search.sv rtl/tx_transport/bpdc_tx_retx_timer.sv
TX_TRANSPORT_SRCS := +incdir+rtl/common rtl/pkg/bpdc_pkg.sv \
                     rtl/common/bpdc_fifo_sync.sv rtl/common/bpdc_ram_1r1w.sv rtl/common/bpdc_ram_sp.sv rtl/common/bpdc_ram_read_stage.sv \
                     rtl/tx_transport/bpdc_tx_retx_ack.sv rtl/tx_transport/bpdc_tx_retx_read.sv \
                     $(TX_RETX_PARTS) \
                     rtl/tx_transport/bpdc_tx_retx.sv \
                     rtl/tx_transport/bpdc_tx_transport.sv \
                     $(TX_TRANSPORT_DIR)/bpdc_tx_transport_tb.sv
TX_RETX_SRCS      := +incdir+rtl/common rtl/pkg/bpdc_pkg.sv \
                     rtl/common/bpdc_fifo_sync.sv rtl/common/bpdc_ram_1r1w.sv rtl/common/bpdc_ram_sp.sv rtl/common/bpdc_ram_read_stage.sv \
                     rtl/tx_transport/bpdc_tx_retx_ack.sv rtl/tx_transport/bpdc_tx_retx_read.sv \
                     $(TX_RETX_PARTS) \
                     rtl/tx_transport/bpdc_tx_retx.sv dv/formal/sby/bpdc_tx_retx_sva.sv \
                     $(TX_TRANSPORT_DIR)/bpdc_tx_retx_tb.sv
TX_TRANSPORT_LOGS := sim.log sim_rand.log sim_w8.log sim_lat2.log sim_lat4.log sim_retx.log \
                     sim_retx_lat2.log

UNIT_TESTS += test-tx_transport

# The second run starts the transport's registers random, the next two take
# the smallest window and a two-cycle RAM read, the next the four-cycle read
# of the default build. The last two run one buffer alone with its bound
# checks, for freed entries, acks across an epoch write and an entry forced
# out while its header words flush, with a one-cycle and a two-cycle read.
.PHONY: test-tx_transport
test-tx_transport:
	mkdir -p $(TX_TRANSPORT_OUT)
	@status=0; \
	$(call sim_run,$(TX_TRANSPORT_SRCS),bpdc_tx_transport_tb,1) > $(TX_TRANSPORT_OUT)/sim.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim.log || echo 'no result'; \
	$(call sim_run_rand,$(TX_TRANSPORT_SRCS) -GWINDOW=128,bpdc_tx_transport_tb,7,bpdc_tx_transport) > $(TX_TRANSPORT_OUT)/sim_rand.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim_rand.log || echo 'no result'; \
	$(call sim_run,$(TX_TRANSPORT_SRCS) -GWINDOW=8,bpdc_tx_transport_tb,3) > $(TX_TRANSPORT_OUT)/sim_w8.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim_w8.log || echo 'no result'; \
	$(call sim_run,$(TX_TRANSPORT_SRCS) -GREAD_LATENCY=2,bpdc_tx_transport_tb,5) > $(TX_TRANSPORT_OUT)/sim_lat2.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim_lat2.log || echo 'no result'; \
	$(call sim_run,$(TX_TRANSPORT_SRCS) -GREAD_LATENCY=4,bpdc_tx_transport_tb,9) > $(TX_TRANSPORT_OUT)/sim_lat4.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim_lat4.log || echo 'no result'; \
	$(call sim_run,$(TX_RETX_SRCS),bpdc_tx_retx_tb,9) > $(TX_TRANSPORT_OUT)/sim_retx.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim_retx.log || echo 'no result'; \
	$(call sim_run,$(TX_RETX_SRCS) -GREAD_LATENCY=2,bpdc_tx_retx_tb,11) > $(TX_TRANSPORT_OUT)/sim_retx_lat2.log 2>&1 || status=1; \
	grep -E '^[0-9]+ passed' $(TX_TRANSPORT_OUT)/sim_retx_lat2.log || echo 'no result'; \
	mkdir -p $(RESULTS); \
	cd $(TX_TRANSPORT_OUT) && awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != $(words $(TX_TRANSPORT_LOGS))) f += $(words $(TX_TRANSPORT_LOGS)) - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(TX_TRANSPORT_LOGS) > $(RESULTS)/test-tx_transport.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-tx_transport.log; \
	exit $$status

# Verilator build of the first run, for the cover points of make coverage
UNIT_COV_SRCS_tx_transport := $(TX_TRANSPORT_SRCS)
UNIT_COV_TOP_tx_transport  := bpdc_tx_transport_tb
