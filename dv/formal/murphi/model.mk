# =============================================================================
# model.mk : Murphi protocol models, run outside CI
# =============================================================================

MODEL_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MODEL_OUT    = $(BUILD)/model
RUMUR       ?= rumur
MODEL_CC    ?= cc
MODEL_LIMIT ?= 300

MODEL_CFLAGS := -O2 -mcx16

# The messages model runs three times from one file: with three packets in
# one sender epoch, with an epoch renewal and two packets per epoch, and with
# a receiver restart and two packets per epoch. Together they run past the
# time limit. The FIFO reset model runs once with traffic for safety and
# once without traffic for the return of both sides after the last reset.
MODELS := transport transport_renew transport_restart rxt_pipe fifo_reset fifo_reset_live

.PHONY: model
model: $(addprefix model-,$(MODELS))
	@cat $(addprefix $(MODEL_OUT)/,$(addsuffix .summary,$(MODELS)))

$(MODEL_OUT)/transport.m: $(MODEL_DIR)/bpdc_transport.m
	@mkdir -p $(MODEL_OUT)
	cp $< $@

$(MODEL_OUT)/transport_renew.m: $(MODEL_DIR)/bpdc_transport.m
	@mkdir -p $(MODEL_OUT)
	sed -e 's/^\(  PER_EPOCH *: \)3;/\12;/' -e 's/^\(  EPOCHS *: \)1;/\12;/' $< > $@
	grep -q '^  EPOCHS        : 2;' $@

$(MODEL_OUT)/transport_restart.m: $(MODEL_DIR)/bpdc_transport.m
	@mkdir -p $(MODEL_OUT)
	sed -e 's/^\(  PER_EPOCH *: \)3;/\12;/' -e 's/^\(  RX_EPOCHS *: \)1;/\12;/' $< > $@
	grep -q 'RX_EPOCHS     : 2;' $@

$(MODEL_OUT)/rxt_pipe.m: $(MODEL_DIR)/bpdc_rxt_pipe.m
	@mkdir -p $(MODEL_OUT)
	cp $< $@

$(MODEL_OUT)/fifo_reset.m: $(MODEL_DIR)/bpdc_fifo_reset.m
	@mkdir -p $(MODEL_OUT)
	cp $< $@

$(MODEL_OUT)/fifo_reset_live.m: $(MODEL_DIR)/bpdc_fifo_reset.m
	@mkdir -p $(MODEL_OUT)
	sed -e 's/^\(  LIVE  : \)0;/\11;/' $< > $@
	grep -q '^  LIVE  : 1;' $@

$(MODEL_OUT)/%.c: $(MODEL_OUT)/%.m
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run fails on any error, on a missing summary and on the time limit.
.PHONY: $(addprefix model-,$(MODELS))
$(addprefix model-,$(MODELS)): model-%: $(MODEL_OUT)/%.bin
	@cd $(MODEL_OUT) && start=$$(date +%s); \
	timeout $(MODEL_LIMIT) ./$*.bin > $*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	states=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $*.log | tail -1); \
	printf '%-18s %-8s %4ss %s\n' $* $$( [ $$status -eq 0 ] && echo pass || echo FAIL ) \
	  $$((end - start)) "$$states" > $*.summary; \
	cat $*.summary; \
	[ $$status -eq 0 ] && grep -q 'No error found' $*.log
