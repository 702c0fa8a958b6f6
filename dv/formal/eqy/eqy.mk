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

# -----------------------------------------------------------------------------
# Sequential proofs from reset
# -----------------------------------------------------------------------------

# Rows whose only difference lies in a reset value or in a state that is never
# reached. The mutated module is renamed with a _mutant suffix, and a miter
# runs both copies from one reset on the same inputs. The proof is by
# k-induction with the state relation of the miter as an asserted property.
MUTANT_EQUIV_ROWS := 23 31
MUTANT_EQUIV_OUT   = $(BUILD)/mutant-equiv
SBY               ?= sby

.PHONY: mutant-equiv $(addprefix mutant-equiv-,$(MUTANT_EQUIV_ROWS))
mutant-equiv: $(addprefix mutant-equiv-,$(MUTANT_EQUIV_ROWS))

$(addprefix mutant-equiv-,$(MUTANT_EQUIV_ROWS)): mutant-equiv-%:
	@rm -rf $(MUTANT_EQUIV_OUT)/$* && mkdir -p $(MUTANT_EQUIV_OUT)/$*/mutant
	@$(PYTHON) $(EQY_ROOT)/scripts/mutants.py mutate $* $(MUTANT_EQUIV_OUT)/$*/copy
	@for file in $(MUTANT_EQUIV_OUT)/$*/copy/*.sv; do \
	  name=$$(basename $$file .sv); \
	  sed -E 's/^module (bpdc_[a-z0-9_]+)/module \1_mutant/' $$file \
	    > $(MUTANT_EQUIV_OUT)/$*/mutant/$${name}_mutant.sv; \
	done
	@sed -e 's#@ROOT@#$(EQY_ROOT)#g' -e 's#@MUTANT@#$(MUTANT_EQUIV_OUT)/$*/mutant#g' \
	  $(EQY_DIR)/bpdc_mutant_$*.sby > $(MUTANT_EQUIV_OUT)/$*/mutant_$*.sby
	@cd $(MUTANT_EQUIV_OUT)/$* && timeout $(EQY_LIMIT) $(SBY) -f mutant_$*.sby \
	  > mutant_$*.log 2>&1; status=$$?; grep -E 'summary: (engine|successful)|DONE' mutant_$*.log; \
	[ $$status -eq 0 ] && grep -q 'DONE (PASS' mutant_$*.log

# -----------------------------------------------------------------------------
# Netlist of a mutated copy against the RTL
# -----------------------------------------------------------------------------

# Rows 31 and 42, each synthesized from its mutated copy and compared with the
# original RTL from one reset. Not part of CI: row 31 is not decided within
# its budget, and row 42 differs there because the buffer's inputs are free.
MUTANT_NETLIST_ROWS    := 31 42
MUTANT_NETLIST_BUDGET  ?= 900
MUTANT_NETLIST_OUT      = $(BUILD)/mutant-netlist
mutant_top_31          := bpdc_crypto_ghash
mutant_boxes_31        := bpdc_gf128_mul
mutant_top_42          := bpdc_tx_retx_walk
mutant_boxes_42        := bpdc_ram_1r1w

.PHONY: $(addprefix mutant-netlist-,$(MUTANT_NETLIST_ROWS))
$(addprefix mutant-netlist-,$(MUTANT_NETLIST_ROWS)): mutant-netlist-%:
	@rm -rf $(MUTANT_NETLIST_OUT)/$* && mkdir -p $(MUTANT_NETLIST_OUT)/$*
	@$(PYTHON) $(EQY_ROOT)/scripts/mutants.py mutate $* $(MUTANT_NETLIST_OUT)/$*/copy
	@sed -e 's#^rtl/#$(EQY_ROOT)/rtl/#' -e 's#+incdir+rtl/#+incdir+$(EQY_ROOT)/rtl/#' \
	  $(EQY_ROOT)/rtl/bpdc_src.f > $(MUTANT_NETLIST_OUT)/$*/gold.f
	@cp $(MUTANT_NETLIST_OUT)/$*/gold.f $(MUTANT_NETLIST_OUT)/$*/gate.f
	@for file in $(MUTANT_NETLIST_OUT)/$*/copy/*.sv; do \
	  sed -i "s#^.*/$$(basename $$file)\$$#$$file#" $(MUTANT_NETLIST_OUT)/$*/gate.f; \
	done
	@$(call netlist_equiv_run,$(MUTANT_NETLIST_OUT)/$*,$(mutant_top_$*),$(MUTANT_NETLIST_OUT)/$*/gold.f,$(MUTANT_NETLIST_OUT)/$*/gate.f,$(MUTANT_NETLIST_BUDGET),$(mutant_boxes_$*))
