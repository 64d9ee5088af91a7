# ============================================================================
# rand.mk : random kernels on chosen seeds, outside CI
# ============================================================================

SEEDS  ?= 1 2 3 4 5 6 7 8
CONFIG ?= full-compute
GLOBAL_ATOMICS ?= 0
SPILL  ?= 0
FAULTS ?= 1
RAND_DIR   := $(BUILD)/rand/$(CONFIG)
RAND_FLAGS  = --config $(CONFIG) --global-atomics $(GLOBAL_ATOMICS) --spill $(SPILL) --faults $(FAULTS)

# Every seed runs even after a failure, and the tally decides the exit code.
# A failing seed is kept by copying its .run and .s into dv/tests/cases.
.PHONY: rand
rand: $(MODEL_BIN) $(BUILD)/tb/$(CONFIG)/Voc_tb_top
	@mkdir -p $(RAND_DIR)
	@failed=""; \
	for seed in $(SEEDS); do \
	  name=rand_x$(subst -,_,$(CONFIG))_$$seed; \
	  $(PYTHON) $(MODEL_DIR)/oc_rand_kernel.py --seed $$seed --name $$name --outdir $(RAND_DIR) $(RAND_FLAGS) >/dev/null \
	  && $(PYTHON) $(MODEL_DIR)/oc_case.py $(RAND_DIR)/$$name.run $(BUILD)/model/cases/$$name --model $(MODEL_BIN) \
	  && $(PYTHON) $(TB_DIR)/oc_run_case.py $$name --build $(BUILD) >$(RAND_DIR)/$$name.log 2>&1 \
	  || failed="$$failed $$seed"; \
	  tail -1 $(RAND_DIR)/$$name.log 2>/dev/null; \
	done; \
	if [ -n "$$failed" ]; then echo "rand $(CONFIG): failing seeds:$$failed"; exit 1; fi; \
	echo "rand $(CONFIG): every seed passed"
