# =============================================================================
# unit.mk : output builder unit test
# =============================================================================

UNIT_TESTS += test-out_builder

BUILDER_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILDER_OUT    = $(BUILD)/unit/out_builder
BUILDER_FILES := -I $(BUILDER_ROOT)/rtl/common $(BUILDER_ROOT)/rtl/pkg/bpdc_pkg.sv \
                 $(addprefix $(BUILDER_ROOT)/,rtl/common/bpdc_fifo_sync.sv \
                 rtl/out_builder/bpdc_out_builder.sv dv/unit/out_builder/bpdc_out_builder_tb.sv)
BUILDER_LOGS  := builder_1.log builder_rand_3.log

# A fixed seed, then the builder from a random register state
.PHONY: test-out_builder
test-out_builder:
	@mkdir -p $(BUILDER_OUT) $(RESULTS)
	@cd $(BUILDER_OUT) && status=0; \
	$(call sim_run,$(BUILDER_FILES),bpdc_out_builder_tb,1) > builder_1.log 2>&1 || status=1; \
	$(call sim_run_rand,$(BUILDER_FILES),bpdc_out_builder_tb,3,bpdc_out_builder) \
	  > builder_rand_3.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 2) f += 2 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(BUILDER_LOGS) > $(RESULTS)/test-out_builder.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-out_builder.log; \
	cat $(RESULTS)/test-out_builder.log; \
	exit $$status
