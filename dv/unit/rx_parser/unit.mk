# =============================================================================
# unit.mk : receive parser tests
# =============================================================================

UNIT_TESTS += test-rx_parser

RXP_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
RXP_OUT    = $(BUILD)/unit/rx_parser
RXP_FILES := -I $(RXP_ROOT)/rtl/common $(addprefix $(RXP_ROOT)/,rtl/pkg/bpdc_pkg.sv \
             rtl/rx_parser/bpdc_rx_pkg.sv rtl/common/bpdc_sync.sv \
             rtl/common/bpdc_fifo_async.sv rtl/common/bpdc_ram_1r1w.sv \
             rtl/common/bpdc_fifo_sync.sv rtl/rx_parser/bpdc_rx_mac_side.sv \
             rtl/rx_parser/bpdc_rx_header.sv rtl/rx_parser/bpdc_rx_csum.sv \
             rtl/rx_parser/bpdc_rx_align.sv rtl/rx_parser/bpdc_rx_parser.sv \
             dv/unit/rx_parser/bpdc_rx_parser_tb.sv)

.PHONY: test-rx_parser
test-rx_parser:
	@mkdir -p $(RXP_OUT) $(RESULTS)
	@cd $(RXP_OUT) && status=0; \
	$(call sim_run,$(RXP_FILES),bpdc_rx_parser_tb,1) > rx_parser_1.log 2>&1 || status=1; \
	$(call sim_run,$(RXP_FILES),bpdc_rx_parser_tb,2) > rx_parser_2.log 2>&1 || status=1; \
	$(call sim_run_rand,$(RXP_FILES),bpdc_rx_parser_tb,3,bpdc_rx_parser) \
	  > rx_parser_rand_3.log 2>&1 || status=1; \
	$(call sim_run,$(RXP_FILES) +mac_period_ps=2090,bpdc_rx_parser_tb,4) \
	  > rx_parser_full_rate_4.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 4) f += 4 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  rx_parser_1.log rx_parser_2.log rx_parser_rand_3.log rx_parser_full_rate_4.log \
	  > $(RESULTS)/test-rx_parser.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-rx_parser.log; \
	cat $(RESULTS)/test-rx_parser.log; \
	exit $$status

# Verilator build of the first run, for the cover points of make coverage
UNIT_COV_SRCS_rx_parser := +incdir+rtl/common rtl/pkg/bpdc_pkg.sv rtl/rx_parser/bpdc_rx_pkg.sv \
                           rtl/common/bpdc_sync.sv rtl/common/bpdc_fifo_async.sv \
                           rtl/common/bpdc_ram_1r1w.sv rtl/common/bpdc_fifo_sync.sv \
                           rtl/rx_parser/bpdc_rx_mac_side.sv rtl/rx_parser/bpdc_rx_header.sv \
                           rtl/rx_parser/bpdc_rx_csum.sv rtl/rx_parser/bpdc_rx_align.sv \
                           rtl/rx_parser/bpdc_rx_parser.sv dv/unit/rx_parser/bpdc_rx_parser_tb.sv
UNIT_COV_TOP_rx_parser  := bpdc_rx_parser_tb
