# =============================================================================
# tools.mk : commands of the simulator, synthesis and layout tools
# =============================================================================

POPPY   ?= poppy
GATESYN ?= gatesyn
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# $(call sim_run,ARGS,TOP,SEED): compile and run in one step, exit 1 on $error
sim_run = $(POPPY) sim $(1) --top $(2) --seed $(3)

# $(call sim_run_rand,ARGS,TOP,SEED,MODULE): registers of MODULE start random
sim_run_rand = $(POPPY) sim $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4)

# $(call sim_run_rand_each,ARGS,TOP,SEED,MODULES): registers of every module listed start random
sim_run_rand_each = $(POPPY) sim $(1) --top $(2) --seed $(3) --two-state=random:$(3) \
                    $(foreach module,$(4),--two-state-module $(module))

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------

# $(call elab_run,FILELIST,TOP): no latch, loop, undriven or multiply driven net
elab_run = $(GATESYN) lint --top $(2) --rules chip --no-latches -f $(1)

# ----------------------------------------------------------------------------
# Equivalence of a mutated copy
# ----------------------------------------------------------------------------

MUTANT_EQCHECK := $(dir $(lastword $(MAKEFILE_LIST)))mutant_eqcheck.sh

# $(call netlist_equiv_run,OUTDIR,TOP,GOLD_LIST,GATE_LIST,BUDGET_S,BLACKBOXES):
# the netlist of the mutated copy against the RTL from one reset
netlist_equiv_run = sh $(MUTANT_EQCHECK) $(1) $(2) $(3) $(4) $(5) "$(SYNTH_LIBS)" "$(6)"
