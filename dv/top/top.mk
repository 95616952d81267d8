# =============================================================================
# top.mk
# Top-level testbench build and runs
# =============================================================================

VERILATE ?= $(VERILATOR)
CXX      ?= g++

TOP_BUILD  := $(BUILD)/top
TOP_TB     := $(TOP_BUILD)/ryg_rls_tb
TB_DIR     := dv/tb
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) $(wildcard dv/model/*.h) sw/ryg_rls_regs.h
TB_TOOLS   := $(TB_DIR)/die_dump.cpp $(TB_DIR)/tb_selftest.cpp
TB_SOURCES := $(filter-out $(TB_TOOLS),$(wildcard $(TB_DIR)/*.cpp))
TB_MODEL   := $(filter-out %_test.cpp,$(wildcard dv/model/ryg_*.cpp))
TB_RTL     := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/*/*.f)
TB_CFLAGS  := -std=c++17 -O2 -I$(abspath $(TB_DIR)) -I$(abspath dv/model) -I$(abspath sw)
TOP_TESTS  := dv/tests/top_tests.txt
TOP_KNOWN  := dv/top/known_issues.txt
TOP_JOBS   ?= 2

TB_DIE     := $(BUILD)/tb-die/die_dump
TB_SELF    := $(BUILD)/tb-self/tb_selftest
TB_MODELS  := $(TB_DIR)/die_model.cpp $(TB_DIR)/phy_model.cpp $(TB_DIR)/axi_memory.cpp \
              $(TB_DIR)/vendor_profile.cpp

.PHONY: test-top check-die tb-top

# -----------------------------------------------------------------------------
# Verilated harness
# -----------------------------------------------------------------------------
$(TOP_TB): $(TB_SOURCES) $(TB_MODEL) $(TB_HEADERS) $(TB_RTL)
	mkdir -p $(TOP_BUILD)
	$(VERILATE) --cc --exe --build -j 2 --assert -Wno-fatal --x-assign unique \
	  --x-initial unique -O2 --top-module ryg_rls_top -f rtl/ryg_rls.f -f rtl/chk/chk.f \
	  --Mdir $(TOP_BUILD) -o ryg_rls_tb -CFLAGS "$(TB_CFLAGS)" \
	  $(abspath $(TB_SOURCES) $(TB_MODEL))

tb-top: $(TOP_TB)

test-top: $(TOP_TB)
	$(PYTHON) $(TB_DIR)/run_top_tests.py $(TOP_TB) $(TOP_TESTS) $(TOP_KNOWN) \
	  $(TOP_BUILD)/logs --jobs $(TOP_JOBS)

# -----------------------------------------------------------------------------
# Die model against SciPy
# -----------------------------------------------------------------------------
$(TB_DIE): $(TB_DIR)/die_dump.cpp $(TB_MODELS) $(TB_HEADERS)
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -I$(TB_DIR) -Isw -o $@ $(TB_DIR)/die_dump.cpp $(TB_MODELS)

$(TB_SELF): $(TB_DIR)/tb_selftest.cpp $(TB_MODELS) $(TB_HEADERS)
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -I$(TB_DIR) -Isw -o $@ $(TB_DIR)/tb_selftest.cpp $(TB_MODELS)

check-die: $(TB_DIE) $(TB_SELF)
	$(TB_SELF) dv/tests/cases
	$(PYTHON) $(TB_DIR)/check_die_draws.py $(TB_DIE)
