# =============================================================================
# mutants.mk : one-line RTL mutants against the unit tests
# =============================================================================

MUTANTS_SCRIPT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/mutants.py
MUTANTS_TIMEOUT ?= 1200
MUTANTS_JOBS    ?= 2

.PHONY: mutants-draw mutants-draw-units mutants

# Adds rows only, up to thirty in all
mutants-draw:
	$(PYTHON) $(MUTANTS_SCRIPT) draw

# Adds MUTANTS_COUNT rows on the units named by MUTANTS_UNITS, for RTL built
# after the first draw
MUTANTS_UNITS ?=
MUTANTS_COUNT ?= 6
mutants-draw-units:
	$(PYTHON) $(MUTANTS_SCRIPT) draw --units $(MUTANTS_UNITS) --count $(MUTANTS_COUNT)

# The sequential equivalence proofs of surviving rows run with the mutants
mutants: mutant-equiv
	@mkdir -p $(BUILD)/mutants
	TMPDIR=$(BUILD)/mutants $(PYTHON) $(MUTANTS_SCRIPT) run --timeout $(MUTANTS_TIMEOUT) --jobs $(MUTANTS_JOBS)

# One row by its number, for example mutant-42
mutant-%:
	@mkdir -p $(BUILD)/mutants
	TMPDIR=$(BUILD)/mutants $(PYTHON) $(MUTANTS_SCRIPT) run --timeout $(MUTANTS_TIMEOUT) $*
