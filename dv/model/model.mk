# ============================================================================
# model.mk : reference model, assembler and their self-tests
# ============================================================================

MODEL_DIR  := dv/model
MODEL_BIN  := $(BUILD)/model/oc_model
MODEL_SRCS := $(wildcard $(MODEL_DIR)/*.cpp)
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
CXX        ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra

$(MODEL_BIN): $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRCS)

.PHONY: model-build test-model
model-build: $(MODEL_BIN)

# Assembler tests, arithmetic against softfloatpy, and kernels with known results
test-model: $(MODEL_BIN)
	$(PYTHON) $(MODEL_DIR)/tests/test_model.py --model $(MODEL_BIN) --work $(BUILD)/model/selftest

UNIT_TESTS += test-model
