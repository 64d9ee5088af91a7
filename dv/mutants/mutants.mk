# ============================================================================
# mutants.mk : one-line RTL mutants against the unit tests
# ============================================================================

MUTANT_DIR  := dv/mutants
MUTANT_REV  ?= HEAD
MUTANT_JOBS ?=
MUTANT_IDS  ?=
MUTANT_FLAGS ?=

.PHONY: mutants
mutants:
	$(or $(PYTHON),python3) $(MUTANT_DIR)/run_mutants.py --rev $(MUTANT_REV) --jobs $(or $(MUTANT_JOBS),0) \
	  --work $(or $(BUILD),build)/mutants $(MUTANT_FLAGS) $(MUTANT_IDS)
