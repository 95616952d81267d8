# =============================================================================
# model.mk
# Build and check the transaction-level reference model
# =============================================================================

MODEL_DIR      := dv/model
MODEL_BUILD    := $(BUILD)/model-ref
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Wpedantic -Werror
MODEL_HEADERS  := $(MODEL_DIR)/ryg_model.h
MODEL_SOURCES  := $(MODEL_DIR)/ryg_model.cpp $(MODEL_DIR)/ryg_llr.cpp

.PHONY: test-model check-model

# -----------------------------------------------------------------------------
# Binaries
# -----------------------------------------------------------------------------
$(MODEL_BUILD)/model_test: $(MODEL_DIR)/model_test.cpp $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/model_test.cpp $(MODEL_SOURCES)

$(MODEL_BUILD)/model_cli: $(MODEL_DIR)/model_cli.cpp $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/model_cli.cpp $(MODEL_SOURCES)

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
test-model: $(MODEL_BUILD)/model_test
	$(MODEL_BUILD)/model_test

check-model: $(MODEL_BUILD)/model_cli
	$(PYTHON) $(MODEL_DIR)/check_model.py --cli $(MODEL_BUILD)/model_cli
