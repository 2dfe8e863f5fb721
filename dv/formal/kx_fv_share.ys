# ============================================================================
# kx_fv_share.ys : Common model of the free-input proof tasks
# ============================================================================

# share and the three prove tasks keep every input free, so they differ only
# in the checks that they assert. This model holds the checks of all four,
# and each task removes the ones it does not prove.
read_slang -D FORMAL -D FV_P_QUOTA -D FV_P_UNIQUE -D FV_P_ISOLATION -D FV_I_REGS -D FV_I_HELD -D FV_I_ROWS -D FV_I_BLOCK -D FV_I_LOOKUP -D FV_I_COMMIT -D FV_I_WRITE -f rtl/kx.f dv/cover/kx_shadow.sv dv/formal/kx_fv_props.sv dv/formal/kx_fv_inv.sv dv/formal/kx_fv_top.sv --top kx_fv_top
prep -top kx_fv_top
chformal -cover -remove
opt_clean
memory_map
opt -fast
techmap
opt -fast
# out-of-range reads give x, which the engines need as a free value
setundef -anyseq
