# ============================================================================
# config.mk : Kalix-TG OpenROAD flow configuration for ASAP7
# ============================================================================

KX_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = kx_tg_top
export DESIGN_NICKNAME      = kx_tg_top

export VERILOG_FILES        = $(addprefix $(KX_ROOT)/,$(filter-out +%,$(shell cat $(KX_ROOT)/rtl/tg/kx_tg.f)))
export VERILOG_INCLUDE_DIRS = $(KX_ROOT)/rtl/tg
export VERILOG_DEFINES      = -D KX_TG_MACRO
export SDC_FILE             = $(KX_ROOT)/syn/tg/kx_tg_top.sdc

# Top parameter overrides as NAME VALUE pairs, empty at full size. A smaller
# IDX_W keeps the tag macros with their top address bits at zero.
KX_TG_LAYOUT_PARAMS        ?=
export VERILOG_TOP_PARAMS   = $(KX_TG_LAYOUT_PARAMS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# One tag RAM per tagged bank and a register file pair for the records
KX_TG_MACROS               := fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS      = $(foreach macro,$(KX_TG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(KX_TG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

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
