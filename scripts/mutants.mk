# =============================================================================
# mutants.mk : one-line RTL mutants against the unit tests
# =============================================================================

MUTANTS_SCRIPT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/mutants.py
MUTANTS_TIMEOUT ?= 1200
MUTANTS_JOBS    ?= 2

.PHONY: mutants-draw mutants

# Adds rows only, up to thirty in all
mutants-draw:
	$(PYTHON) $(MUTANTS_SCRIPT) draw

mutants:
	@mkdir -p $(BUILD)/mutants
	TMPDIR=$(BUILD)/mutants $(PYTHON) $(MUTANTS_SCRIPT) run --timeout $(MUTANTS_TIMEOUT) --jobs $(MUTANTS_JOBS)
