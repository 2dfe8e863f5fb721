# ============================================================================
# config.mk : Kalix-LP OpenROAD flow configuration for ASAP7
# ============================================================================

KX_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = kx_top
export DESIGN_NICKNAME      = kx_top

export VERILOG_FILES        = $(addprefix $(KX_ROOT)/,$(filter-out +%,$(shell cat $(KX_ROOT)/rtl/kx.f)))
export VERILOG_INCLUDE_DIRS = $(KX_ROOT)/rtl
export SDC_FILE             = $(KX_ROOT)/syn/kx_top.sdc

# The whole block is past the cell limit of a whole-block layout, so the
# layout keeps two threads, four ways and eight log banks and shrinks the rest.
KX_LAYOUT_PARAMS           ?= SETS 2 FTQ_DEPTH 8 LOG_DEPTH 16 LOG_BANKS 8
export VERILOG_TOP_PARAMS   = $(KX_LAYOUT_PARAMS)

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

# The late main inputs and the response outputs are placed side by side.
export PRE_IO_PLACEMENT_TCL = $(KX_ROOT)/syn/kx_pins.tcl

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# The repairs after clock-tree synthesis and global routing aim 50 ps above
# zero setup slack, because the response outputs moved by about 35 ps
# between those repairs and the routed result. The sign-off check of
# pnr_report.tcl stays at zero slack with the constraints of kx_top.sdc.
export SETUP_SLACK_MARGIN   = 50
