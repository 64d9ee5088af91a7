# ============================================================================
# model.mk : Murphi protocol models of the L1, run with rumur
# ============================================================================

PROTOCOL_DIR    := dv/protocol
PROTOCOL_BUILD  := $(BUILD)/protocol
PROTOCOL_MODELS := oc_l1_msg oc_l1_pipe
RUMUR           ?= rumur
RUMUR_FLAGS     := --threads 2 --deadlock-detection off
MODEL_SECONDS   := 300

.PHONY: model $(addprefix model-,$(PROTOCOL_MODELS))
model: $(addprefix model-,$(PROTOCOL_MODELS))

# Deadlock detection is off because the models end in a quiet state with no
# rule enabled; progress is checked by each model's liveness property.
$(addprefix model-,$(PROTOCOL_MODELS)): model-%: $(PROTOCOL_DIR)/%.m
	@mkdir -p $(PROTOCOL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $(PROTOCOL_BUILD)/$*.c $<
	cc -O2 -mcx16 -pthread -o $(PROTOCOL_BUILD)/$* $(PROTOCOL_BUILD)/$*.c
	@if timeout $(MODEL_SECONDS) $(PROTOCOL_BUILD)/$* > $(PROTOCOL_BUILD)/$*.log 2>&1 \
	    && grep -q "No error found" $(PROTOCOL_BUILD)/$*.log; then \
	  grep -A2 "State Space Explored" $(PROTOCOL_BUILD)/$*.log | tail -n 1; \
	  echo "PASS $*"; \
	else \
	  grep -v "liveness constraints proved\|states explored in" $(PROTOCOL_BUILD)/$*.log | tail -n 60; \
	  echo "FAIL $* (error, or longer than $(MODEL_SECONDS) s)"; \
	  exit 1; \
	fi
