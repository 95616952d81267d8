# =============================================================================
# Makefile
# Lint, elaboration and test targets of the block
# =============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
VERIBLE   ?= verible-verilog-format
PYTHON    ?= python3
CXX       ?= g++
BUILD     ?= build

TOP    := ryg_rls_top
RTL_F  := rtl/ryg_rls.f
CHK_F  := rtl/chk/chk.f
WAIVER := rtl/lint/waivers.vlt

RRS_TOP   := ryg_rrs_top
RRS_RTL_F := rtl/rrs/ryg_rrs.f
RRS_CHK_F := rtl/rrs/chk/chk.f

RTL_SOURCES := $(sort $(wildcard rtl/*.sv rtl/*/*.sv rtl/rrs/*/*.sv))

export VERILATOR BUILD PYTHON CXX

.PHONY: all lint lint-verilator lint-checkers lint-slang lint-format lint-rrs test test-unit \
  test-rrs-unit format clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-checkers lint-slang lint-format lint-rrs

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVER) -f $(RTL_F) --top-module $(TOP)

lint-checkers:
	$(VERILATOR) --lint-only -Wall --assert $(WAIVER) rtl/lint/checkers.vlt \
	  -f $(RTL_F) -f $(CHK_F) --top-module $(TOP)

lint-slang:
	$(SLANG) --quiet -Werror -f $(RTL_F) --top $(TOP)
	$(SLANG) --quiet -Werror -f $(RTL_F) -f $(CHK_F) --top $(TOP)

lint-rrs:
	$(VERILATOR) --lint-only -Wall $(WAIVER) -f $(RRS_RTL_F) --top-module $(RRS_TOP)
	$(VERILATOR) --lint-only -Wall --assert $(WAIVER) rtl/lint/checkers.vlt \
	  -f $(RRS_RTL_F) -f $(RRS_CHK_F) --top-module $(RRS_TOP)
	$(SLANG) --quiet -Werror -f $(RRS_RTL_F) --top $(RRS_TOP)
	$(SLANG) --quiet -Werror -f $(RRS_RTL_F) -f $(RRS_CHK_F) --top $(RRS_TOP)

lint-format:
	$(VERIBLE) --verify --inplace --column_limit=100 $(RTL_SOURCES)

format:
	$(VERIBLE) --inplace --column_limit=100 $(RTL_SOURCES)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_FRAGMENTS := $(sort $(wildcard dv/unit/*/unit.mk))
include $(UNIT_FRAGMENTS)
RRS_UNIT_FRAGMENTS := $(sort $(wildcard dv/rrs/unit/*/unit.mk))
include $(RRS_UNIT_FRAGMENTS)
-include dv/model/model.mk
-include dv/top/top.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk
include dv/rrs/model/model.mk
include dv/rrs/tb/rrs_top.mk
include dv/rrs/murphi/model.mk

UNIT_TESTS := $(patsubst dv/unit/%/unit.mk,test-%,$(UNIT_FRAGMENTS))
RRS_UNIT_TESTS := $(patsubst dv/rrs/unit/%/unit.mk,test-rrs-%,$(RRS_UNIT_FRAGMENTS))

test-unit: $(UNIT_TESTS)

test-rrs-unit: $(RRS_UNIT_TESTS)

test: test-unit test-model check-model check-die test-top test-rrs-unit test-rrs-model \
  check-rrs-model test-rrs-top

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Elaboration, synthesis and simulator targets
# -----------------------------------------------------------------------------
include tools/tools.mk
