# =============================================================================
# unit.mk : substitution datapath and output builder unit test
# =============================================================================

UNIT_TESTS += test-subst

SUBST_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SUBST_OUT    = $(BUILD)/unit/subst
SUBST_FILES := -I $(SUBST_ROOT)/rtl/common $(SUBST_ROOT)/rtl/pkg/bpdc_pkg.sv \
               $(addprefix $(SUBST_ROOT)/,rtl/common/bpdc_ram_1r1w.sv \
               rtl/common/bpdc_ram_sp.sv rtl/common/bpdc_ram_read_stage.sv \
               rtl/common/bpdc_secded_enc.sv rtl/common/bpdc_secded_dec.sv \
               rtl/common/bpdc_fifo_sync.sv rtl/common/bpdc_mul_pipe.sv \
               rtl/subst/bpdc_subst_add.sv rtl/subst/bpdc_subst_cordic_stage.sv \
               rtl/subst/bpdc_subst_rotate.sv \
               rtl/subst/bpdc_subst_vector.sv rtl/subst/bpdc_subst_interp.sv \
               rtl/subst/bpdc_subst_front.sv \
               rtl/subst/bpdc_subst_back.sv rtl/subst/bpdc_subst_angle.sv \
               rtl/subst/bpdc_subst_issue.sv rtl/subst/bpdc_subst_copy.sv \
               rtl/subst/bpdc_subst_out.sv \
               rtl/subst/bpdc_subst_fill.sv rtl/subst/bpdc_subst.sv \
               rtl/out_builder/bpdc_out_builder.sv dv/formal/sby/bpdc_subst_credit_sva.sv \
               dv/unit/subst/bpdc_subst_tb.sv)

# Two fixed seeds, the second with the copy RAM at 512 streams, then each
# unit from a random register state
.PHONY: test-subst
test-subst:
	@mkdir -p $(SUBST_OUT) $(RESULTS)
	@cd $(SUBST_OUT) && status=0; \
	$(call sim_run,$(SUBST_FILES),bpdc_subst_tb,1) > seed_1.log 2>&1 || status=1; \
	$(call sim_run,$(SUBST_FILES) -GNUM_STREAMS=512,bpdc_subst_tb,23) > seed_23.log 2>&1 \
	  || status=1; \
	$(call sim_run_rand,$(SUBST_FILES),bpdc_subst_tb,6,bpdc_subst) \
	  > rand_subst_6.log 2>&1 || status=1; \
	$(call sim_run_rand,$(SUBST_FILES),bpdc_subst_tb,8,bpdc_out_builder) \
	  > rand_builder_8.log 2>&1 || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != 4) f += 4 - n; printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  seed_1.log seed_23.log rand_subst_6.log rand_builder_8.log \
	  > $(RESULTS)/test-subst.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-subst.log; \
	cat $(RESULTS)/test-subst.log; \
	exit $$status

include $(SUBST_ROOT)/dv/unit/subst/accuracy.mk
