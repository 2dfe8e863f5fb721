# ============================================================================
# kx_elab.ys : Elaboration checks of kx_top
# ============================================================================

read_slang -f rtl/kx.f --top kx_top
hierarchy -check -top kx_top
proc
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
