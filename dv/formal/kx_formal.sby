# ============================================================================
# kx_formal.sby : Proofs of kx_top at the formal size
# ============================================================================

[tasks]
log_bmc    log bmc
share_bmc  share bmc
log_reach  log reach
share_reach share reach

[options]
bmc: mode bmc
log_bmc: depth 14
share_bmc: depth 12
reach: mode cover
reach: depth 14
multiclock off

[engines]
bmc: abc bmc3
reach: smtbmc yices

[script]
log: read_slang -D FORMAL -D FV_LOG -D FV_NO_APB -D FV_NO_FLUSH -D FV_FEW_PC -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
share: read_slang -D FORMAL -D FV_SHARE -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
prep -top kx_fv_top
memory_map
opt -fast
techmap
opt -fast
# out-of-range reads give x, which the AIGER engines need as a free value
setundef -anyseq

[files]
rtl rtl
kx_shadow.sv dv/cover/kx_shadow.sv
kx_fv_props.sv dv/formal/kx_fv_props.sv
kx_fv_top.sv dv/formal/kx_fv_top.sv
