# =============================================================================
# mul.mk : pipelined multiplier unit test
# =============================================================================

UNIT_TESTS += test-mul_pipe

MUL_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
MUL_OUT    = $(BUILD)/unit/mul_pipe
MUL_FILES := $(addprefix $(MUL_ROOT)/,rtl/common/bpdc_mul_pipe.sv \
             dv/unit/common/bpdc_mul_pipe_tb.sv)

# Name, parameters and seed of each run: the shapes the aligner and the
# substitution unit use, then an odd digit width and a non-default stage count
MUL_RUNS := s32x32_d8:-G+A_W=32+-G+B_W=32+-G+SIGNED_A=1+-G+DIGIT_W=8:1 \
            s37x30_d8:-G+A_W=37+-G+B_W=30+-G+SIGNED_A=1+-G+DIGIT_W=8:2 \
            s48x32_d8:-G+A_W=48+-G+B_W=32+-G+SIGNED_A=1+-G+DIGIT_W=8:3 \
            u32x9_d16:-G+A_W=32+-G+B_W=9+-G+SIGNED_A=0+-G+DIGIT_W=16:4 \
            u64x32_d16:-G+A_W=64+-G+B_W=32+-G+SIGNED_A=0+-G+DIGIT_W=16:5 \
            u8x30_d16:-G+A_W=8+-G+B_W=30+-G+SIGNED_A=0+-G+DIGIT_W=16:6 \
            u48x32_d16_a3:-G+A_W=48+-G+B_W=32+-G+SIGNED_A=0+-G+DIGIT_W=16+-G+ADD_STAGES=3:7 \
            s20x12_d5_a1:-G+A_W=20+-G+B_W=12+-G+SIGNED_A=1+-G+DIGIT_W=5+-G+ADD_STAGES=1:8
MUL_LOGS := $(foreach run,$(MUL_RUNS),$(word 1,$(subst :, ,$(run))).log)

# Each run writes its own log, and the target log holds the totals
.PHONY: test-mul_pipe
test-mul_pipe:
	@mkdir -p $(MUL_OUT) $(RESULTS)
	@cd $(MUL_OUT) && status=0; \
	$(foreach run,$(MUL_RUNS),$(call sim_run,$(MUL_FILES) \
	  $(subst +, ,$(word 2,$(subst :, ,$(run)))),bpdc_mul_pipe_tb,$(word 3,$(subst :, ,$(run)))) \
	  > $(word 1,$(subst :, ,$(run))).log 2>&1 || status=1;) \
	awk '/^[0-9]+ passed, [0-9]+ failed/ { p += $$1; f += $$3; n++ } \
	  END { if (n != $(words $(MUL_RUNS))) f += $(words $(MUL_RUNS)) - n; \
	  printf "%d passed, %d failed\n", p, f; exit f != 0 }' \
	  $(MUL_LOGS) > $(RESULTS)/test-mul_pipe.log || status=1; \
	echo "exit $$status" >> $(RESULTS)/test-mul_pipe.log; \
	cat $(RESULTS)/test-mul_pipe.log; \
	exit $$status
