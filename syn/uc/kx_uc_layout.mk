# ============================================================================
# kx_uc_layout.mk : Kalix-UC layout size
# ============================================================================

# 8 sets is the smallest size whose 64 lines fill a pair of 64-word macros.
# The other sizes are the defaults of kx_uc_top.
KX_UC_LAYOUT_SETS       = 8
KX_UC_LAYOUT_FILL_LINES = 8
KX_UC_LAYOUT_FILL_RUNS  = 4
KX_UC_LAYOUT_RSP_DEPTH  = 4
