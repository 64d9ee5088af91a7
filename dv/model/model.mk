# ============================================================================
# model.mk : reference model, assembler and their self-tests
# ============================================================================

MODEL_DIR  := dv/model
MODEL_BIN  := $(BUILD)/model/oc_model
MODEL_SRCS := $(wildcard $(MODEL_DIR)/*.cpp)
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
CXX        ?= g++
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(BUILD)/model/obj/%.o,$(MODEL_SRCS))
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra

# Each source compiles alone, so the objects go through the compiler cache
$(BUILD)/model/obj/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(CXX) $(MODEL_CXXFLAGS) -c -o $@ $<

# Linked to a temporary name and renamed, so no reader ever sees half a binary
$(MODEL_BIN): $(MODEL_OBJS)
	$(CXX) $(MODEL_CXXFLAGS) -o $@.tmp $(MODEL_OBJS)
	mv -f $@.tmp $@

.PHONY: model-build test-model
model-build: $(MODEL_BIN)

# Assembler tests, arithmetic against softfloatpy, and kernels with known results
test-model: $(MODEL_BIN)
	$(PYTHON) $(MODEL_DIR)/tests/test_model.py --model $(MODEL_BIN) --work $(BUILD)/model/selftest

UNIT_TESTS += test-model

# make test builds the model before any test starts, because test-model and
# every top-level case read it
TEST_FIRST += $(MODEL_BIN)

# ---- test cases through the model ----
# build/model/cases/<case>/ receives mem.txt, desc.txt, errors.txt, dump.txt,
# plusargs.txt, config.txt and expect.txt for the top-level testbench
MODEL_CASES := $(basename $(notdir $(wildcard dv/tests/cases/*.run)))

$(BUILD)/model/cases/%/expect.txt: dv/tests/cases/%.run $(wildcard dv/tests/cases/*.s) $(MODEL_BIN) dv/asm/oc_asm.py
	$(PYTHON) $(MODEL_DIR)/oc_case.py $< $(dir $@) --model $(MODEL_BIN)

.PHONY: model-cases
model-cases: $(foreach c,$(MODEL_CASES),$(BUILD)/model/cases/$(c)/expect.txt)
