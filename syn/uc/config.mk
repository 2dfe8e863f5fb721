# ============================================================================
# config.mk : Kalix-UC OpenROAD flow configuration for ASAP7
# ============================================================================

KX_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = kx_uc_top
export DESIGN_NICKNAME      = kx_uc_top

export VERILOG_FILES        = $(addprefix $(KX_ROOT)/,$(filter-out +%,$(shell cat $(KX_ROOT)/rtl/uc/kx_uc.f)))
export VERILOG_INCLUDE_DIRS = $(KX_ROOT)/rtl/uc
export VERILOG_DEFINES      = -D KX_UC_RAM_MACRO
export SDC_FILE             = $(KX_ROOT)/syn/uc/kx_uc_top.sdc

# The layout runs at 8 sets, the smallest size whose 64 lines fill a pair of
# 64-word macros. Every other size is kept.
KX_UC_LAYOUT_PARAMS        ?= SETS 8
export VERILOG_TOP_PARAMS   = $(KX_UC_LAYOUT_PARAMS)

# ----------------------------------------------------------------------------
# Data RAM macros
# ----------------------------------------------------------------------------
KX_UC_MACRO                ?= fakeram7_64x256
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/$(KX_UC_MACRO).lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/$(KX_UC_MACRO).lib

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
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.60
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*
