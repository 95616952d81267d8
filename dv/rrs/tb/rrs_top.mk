# =============================================================================
# rrs_top.mk
# Top-level testbench build and runs of the sequencer
# =============================================================================

RRS_TOP_BUILD   := $(BUILD)/rrs-top
RRS_TOP_TB      := $(RRS_TOP_BUILD)/ryg_rrs_tb
RRS_TB_DIR      := dv/rrs/tb
RRS_TB_SHARED   := dv/tb/die_model.cpp dv/tb/phy_model.cpp dv/tb/vendor_profile.cpp \
                   dv/tb/apb_driver.cpp
RRS_TB_SOURCES  := $(wildcard $(RRS_TB_DIR)/*.cpp) $(RRS_TB_SHARED)
RRS_TB_MODEL    := $(filter-out %_test.cpp,$(wildcard dv/rrs/model/ryg_*.cpp))
RRS_TB_HEADERS  := $(wildcard $(RRS_TB_DIR)/*.h dv/rrs/model/*.h dv/tb/*.h) \
                   sw/ryg_rrs_regs.h sw/ryg_rls_regs.h
RRS_TB_RTL      := $(wildcard rtl/*.sv rtl/common/* rtl/seq/*.sv rtl/rrs/*.sv rtl/rrs/*/*.sv \
                   rtl/rrs/*.f rtl/rrs/*/*.f)
RRS_TB_BOARD    := $(if $(wildcard $(RRS_TB_DIR)/rrs_scoreboard.cpp),-DRRS_HAVE_SCOREBOARD=1)
RRS_TB_CFLAGS   := -std=c++17 -O2 $(RRS_TB_BOARD) -I$(abspath $(RRS_TB_DIR)) \
                   -I$(abspath dv/tb) -I$(abspath dv/rrs/model) -I$(abspath sw)
RRS_TOP_TESTS   := dv/tests/rrs_top_tests.txt
RRS_TOP_KNOWN   := $(RRS_TB_DIR)/known_issues.txt
RRS_TOP_JOBS    ?= 4
RRS_TOP_TIMEOUT ?= 300

.PHONY: tb-rrs-top test-rrs-top

$(RRS_TOP_TB): $(RRS_TB_SOURCES) $(RRS_TB_MODEL) $(RRS_TB_HEADERS) $(RRS_TB_RTL)
	mkdir -p $(RRS_TOP_BUILD)
	$(VERILATOR) --cc --exe --build -j 4 --assert -Wno-fatal --x-assign unique \
	  --x-initial unique -O2 --top-module ryg_rrs_top -f rtl/rrs/ryg_rrs.f -f rtl/rrs/chk/chk.f \
	  --Mdir $(RRS_TOP_BUILD) -o ryg_rrs_tb -CFLAGS "$(RRS_TB_CFLAGS)" \
	  $(abspath $(RRS_TB_SOURCES) $(RRS_TB_MODEL))

tb-rrs-top: $(RRS_TOP_TB)

test-rrs-top: $(RRS_TOP_TB)
	$(PYTHON) dv/tb/run_top_tests.py $(RRS_TOP_TB) $(RRS_TOP_TESTS) $(RRS_TOP_KNOWN) \
	  $(RRS_TOP_BUILD)/logs --jobs $(RRS_TOP_JOBS) --timeout $(RRS_TOP_TIMEOUT)
