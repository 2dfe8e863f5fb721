# ============================================================================
# config.mk : Kalix-UC OpenROAD flow configuration for ASAP7
# ============================================================================

KX_ROOT    ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
KX_UC_UNIT ?= tag

# ----------------------------------------------------------------------------
# Layout size
# ----------------------------------------------------------------------------
# Every unit is laid out on its own at the layout size. The RAM holds one
# word per line, 8 ways of every set.
include $(KX_ROOT)/syn/uc/kx_uc_layout.mk

KX_UC_RAM_DEPTH      = $(shell echo $$(( $(KX_UC_LAYOUT_SETS) * 8 )))

KX_UC_PARAMS_tag     = SETS $(KX_UC_LAYOUT_SETS)
KX_UC_PARAMS_lookup  = SETS $(KX_UC_LAYOUT_SETS) RSP_DEPTH $(KX_UC_LAYOUT_RSP_DEPTH)
KX_UC_PARAMS_rsp     = SETS $(KX_UC_LAYOUT_SETS) RSP_DEPTH $(KX_UC_LAYOUT_RSP_DEPTH)
KX_UC_PARAMS_fill    = SETS $(KX_UC_LAYOUT_SETS) FILL_LINES $(KX_UC_LAYOUT_FILL_LINES) FILL_RUNS $(KX_UC_LAYOUT_FILL_RUNS)
KX_UC_PARAMS_install = SETS $(KX_UC_LAYOUT_SETS)
KX_UC_PARAMS_inval   =
KX_UC_PARAMS_regs    =
KX_UC_PARAMS_ram     = DEPTH $(KX_UC_RAM_DEPTH) WIDTH 417

# Core utilization in percent. The lookup, install and invalidation units
# have far more port bits than cells, so their die is sized for the pins.
KX_UC_UTIL_tag       = 40
KX_UC_UTIL_lookup    = 8
KX_UC_UTIL_rsp       = 35
KX_UC_UTIL_fill      = 40
KX_UC_UTIL_install   = 8
KX_UC_UTIL_inval     = 10
KX_UC_UTIL_regs      = 40
KX_UC_UTIL_ram       = 25

ifeq ($(origin KX_UC_UTIL_$(KX_UC_UNIT)),undefined)
$(error KX_UC_UNIT $(KX_UC_UNIT) is not a unit of kx_uc_top)
endif

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = kx_uc_$(KX_UC_UNIT)
export DESIGN_NICKNAME      = kx_uc_$(KX_UC_UNIT)

export VERILOG_FILES        = $(addprefix $(KX_ROOT)/,$(filter-out +%,$(shell cat $(KX_ROOT)/rtl/uc/kx_uc.f)))
export VERILOG_INCLUDE_DIRS = $(KX_ROOT)/rtl/uc
export VERILOG_DEFINES      = -D KX_UC_RAM_MACRO
export VERILOG_TOP_PARAMS   = $(KX_UC_PARAMS_$(KX_UC_UNIT))
export SDC_FILE             = $(KX_ROOT)/syn/uc/kx_uc_top.sdc

# ----------------------------------------------------------------------------
# Data RAM macros
# ----------------------------------------------------------------------------
KX_UC_MACRO                ?= fakeram7_64x256
ifeq ($(KX_UC_UNIT),ram)
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/$(KX_UC_MACRO).lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/$(KX_UC_MACRO).lib
export MACRO_PLACEMENT_TCL  = $(KX_ROOT)/syn/uc/kx_uc_macro_place.tcl
export PRE_IO_PLACEMENT_TCL = $(KX_ROOT)/syn/uc/kx_uc_ram_pins.tcl
endif

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc

# The platform's full-adder map is left out, so adders keep the Kogge-Stone
# carry network of the generic synthesis.
export ADDER_MAP_FILE       =

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION     = $(KX_UC_UTIL_$(KX_UC_UNIT))
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.60
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# The repairs after clock-tree synthesis and global routing aim 50 ps above
# zero setup slack, because the compare path of kx_uc_tag from cmp_set to
# cmp_end, which crosses the unit between two 20% port budgets, stood at
# -44 ps after global placement. The sign-off check of kx_uc_pnr_report.tcl
# stays at zero slack with the constraints of kx_uc_top.sdc.
export SETUP_SLACK_MARGIN   = 50
