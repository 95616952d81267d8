# =============================================================================
# config.mk
# Layout settings of one unit for the stock flow
# =============================================================================

# The calling make gives PNR_UNIT (the unit's name), PNR_TOP (its top module)
# and PNR_NETLIST (its synthesized netlist).
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MACRO_DIR   = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export PLATFORM            = ihp-sg13g2
export DESIGN_NAME        ?= $(PNR_TOP)
export FLOW_VARIANT        = base
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(LAYOUT_DIR)/ryg_rls.sdc

# -----------------------------------------------------------------------------
# Corners and SRAM macros
# -----------------------------------------------------------------------------
export CORNERS = slow fast

MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist \
         RM_IHPSG13_1P_512x64_c2_bm_bist \
         RM_IHPSG13_1P_256x64_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(MACROS),$(MACRO_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(MACROS),$(MACRO_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(MACROS),$(MACRO_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(MACROS),$(MACRO_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(MACROS),$(MACRO_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# -----------------------------------------------------------------------------
# Floorplan per unit
# -----------------------------------------------------------------------------
# Units without macros are sized by utilization. Units with macros get a
# fixed die, on which the flow's macro placer puts the macros.
UTILIZATION_regs          = 40
UTILIZATION_queue         = 45
UTILIZATION_seq           = 45
UTILIZATION_sweep         = 40
UTILIZATION_llr           = 45
UTILIZATION_writer        = 45
UTILIZATION_delta_intake  = 40
UTILIZATION_delta_context = 40
UTILIZATION_delta_class   = 40
UTILIZATION_delta_cell    = 40
UTILIZATION_delta_count   = 40
UTILIZATION_delta_output  = 40

DIE_hist          = 0 0 1100 700
CORE_hist         = 20 20 1080 680
DIE_fetch         = 0 0 2200 2200
CORE_fetch        = 20 20 2180 2180
DIE_delta_state   = 0 0 2200 2200
CORE_delta_state  = 20 20 2180 2180
DIE_delta_window  = 0 0 2200 2200
CORE_delta_window = 20 20 2180 2180
DIE_delta         = 0 0 3200 3200
CORE_delta        = 20 20 3180 3180

ifneq ($(DIE_$(PNR_UNIT)),)
export DIE_AREA  = $(DIE_$(PNR_UNIT))
export CORE_AREA = $(CORE_$(PNR_UNIT))
else
export CORE_UTILIZATION = $(UTILIZATION_$(PNR_UNIT))
endif

export PDN_TCL          = $(LAYOUT_DIR)/pdn.tcl
export MACRO_PLACE_HALO = 40 40
export PLACE_DENSITY    = 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired to 0.3 ns, because the extracted parasitics took up to
# 0.26 ns of fast-corner hold slack from the estimate after global routing on
# the units with macros, whose clock trees are deep.
export HOLD_SLACK_MARGIN  = 0.3
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT    = 100

export NUM_CORES ?= 4

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
export PRE_CTS_TCL           = $(LAYOUT_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/layout_figures.tcl
