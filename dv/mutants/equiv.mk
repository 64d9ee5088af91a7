# ============================================================================
# equiv.mk : equivalence proofs of waived mutants
# ============================================================================

EQUIV_IDS := M06

.PHONY: mutants-equiv
mutants-equiv:
	@mkdir -p $(BUILD)/mutants-equiv
	@set -e; for id in $(EQUIV_IDS); do \
	  TMPDIR=/tmp TERM=xterm $(PYTHON) dv/mutants/equiv.py --work $(BUILD)/mutants-equiv --jobs $(JOBS) $$id; \
	done
