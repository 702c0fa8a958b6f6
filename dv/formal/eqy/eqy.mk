# =============================================================================
# eqy.mk : equivalence proofs for surviving mutants
# =============================================================================

EQY_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
EQY_ROOT   := $(abspath $(EQY_DIR)/../../..)
EQY_OUT     = $(BUILD)/eqy
EQY        ?= eqy
EQY_LIMIT  ?= 900

# Proof name, mutant row and the module config
EQY_PROOFS := host_rx_19 tmr_buckets_10

eqy_row_host_rx_19        := 19
eqy_config_host_rx_19     := bpdc_ctrl_host_rx.eqy
eqy_row_tmr_buckets_10    := 10
eqy_config_tmr_buckets_10 := bpdc_tmr_buckets.eqy

.PHONY: eqy $(addprefix eqy-,$(EQY_PROOFS))
eqy: $(addprefix eqy-,$(EQY_PROOFS))

# The mutated copy is written under the build folder, never into rtl/
$(addprefix eqy-,$(EQY_PROOFS)): eqy-%:
	@mkdir -p $(EQY_OUT)/$*
	@$(PYTHON) $(EQY_ROOT)/scripts/mutants.py mutate $(eqy_row_$*) $(EQY_OUT)/$*/mutant
	@sed -e 's#@ROOT@#$(EQY_ROOT)#g' -e 's#@MUTANT@#$(EQY_OUT)/$*/mutant#g' \
	  $(EQY_DIR)/$(eqy_config_$*) > $(EQY_OUT)/$*/$*.eqy
	@cd $(EQY_OUT)/$* && timeout $(EQY_LIMIT) $(EQY) -f -d work $*.eqy > $*.log 2>&1; \
	status=$$?; tail -2 $*.log; \
	[ $$status -eq 0 ] && grep -q 'DONE (PASS' $*.log
