# =============================================================================
# formal.mk : SymbiYosys proofs at the proof sizes
# =============================================================================

FORMAL_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_OUT    = $(BUILD)/formal
SBY          ?= sby
FORMAL_LIMIT ?= 2400

PROOFS := timer_wheel tx_transport
TASKS  := bmc cover

FORMAL_RUNS := $(foreach p,$(PROOFS),$(foreach t,$(TASKS),formal-$(p)-$(t)))

# Delivery, record ownership, the NAK bound, the GHASH forwarding, the
# substitution read order and job credits are proved by induction, the
# close order by induction on the slot mapper's contract and to a depth,
# and the timer delivery bound to a depth
FORMAL_RUNS += formal-timer_wheel-prove \
               formal-rx_transport-prove formal-rx_transport-cover \
               formal-record_store-prove formal-record_store-cover \
               formal-nak_bound-prove formal-nak_bound-cover \
               formal-tmr_delivery-bmc formal-tmr_delivery-cover \
               formal-ghash_forward-prove formal-ghash_forward-cover \
               formal-subst_reread-prove formal-subst_reread-cover \
               formal-subst_credit-prove formal-subst_credit-cover

# Unbounded attempts at the retransmit rule with the default RAM read
# latency, by PDR and by k-induction. Neither is decided (Formal proofs,
# section Not proved), so they stay outside make formal.
FORMAL_ATTEMPTS := formal-tx_transport-pdr formal-tx_transport-prove

# Unbounded attempts at room for every settled grant, also undecided
FORMAL_ATTEMPTS += formal-retx_room-pdr formal-retx_room-prove formal-retx_room-cover

.PHONY: formal $(FORMAL_RUNS) $(FORMAL_ATTEMPTS)
formal: $(FORMAL_RUNS)

# A failed, undecided or timed-out run fails the target, and so does a cover
# that is never reached, because the bounded proof would then be empty.
$(FORMAL_RUNS) $(FORMAL_ATTEMPTS): formal-%:
	@mkdir -p $(FORMAL_OUT)
	@run=$*; proof=$${run%-*}; task=$${run##*-}; \
	cd $(FORMAL_DIR) && timeout $(FORMAL_LIMIT) $(SBY) -f -d $(FORMAL_OUT)/$$run \
	  bpdc_$$proof.sby $$task > $(FORMAL_OUT)/$$run.log 2>&1; status=$$?; \
	grep -E 'DONE|summary' $(FORMAL_OUT)/$$run.log | tail -4; \
	[ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_OUT)/$$run.log
