# =============================================================================
# model.mk
# Build and check the sequencer reference model
# =============================================================================

RRS_MODEL_DIR      := dv/rrs/model
RRS_MODEL_BUILD    := $(BUILD)/rrs-model
RRS_MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Wpedantic -Werror
RRS_MODEL_HEADERS  := $(RRS_MODEL_DIR)/ryg_rrs_model.h
RRS_MODEL_SOURCES  := $(RRS_MODEL_DIR)/ryg_rrs_model.cpp
RRS_BOARD_DIR      := dv/rrs/tb
RRS_BOARD_HEADERS  := $(RRS_BOARD_DIR)/rrs_scoreboard.h dv/tb/tb_log.h
RRS_BOARD_SOURCES  := $(RRS_BOARD_DIR)/rrs_scoreboard.cpp

.PHONY: test-rrs-model check-rrs-model

# -----------------------------------------------------------------------------
# Binary
# -----------------------------------------------------------------------------
$(RRS_MODEL_BUILD)/model_test: $(RRS_MODEL_DIR)/model_test.cpp $(RRS_MODEL_SOURCES) \
                               $(RRS_MODEL_HEADERS) $(RRS_BOARD_SOURCES) $(RRS_BOARD_HEADERS)
	@mkdir -p $(RRS_MODEL_BUILD)
	$(CXX) $(RRS_MODEL_CXXFLAGS) -I$(RRS_MODEL_DIR) -I$(RRS_BOARD_DIR) -Idv/tb -o $@ \
	  $(RRS_MODEL_DIR)/model_test.cpp $(RRS_MODEL_SOURCES) $(RRS_BOARD_SOURCES)

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
test-rrs-model: $(RRS_MODEL_BUILD)/model_test
	$(RRS_MODEL_BUILD)/model_test

check-rrs-model: $(RRS_MODEL_BUILD)/model_test
	$(PYTHON) $(RRS_MODEL_DIR)/check_model.py --model $(RRS_MODEL_BUILD)/model_test
