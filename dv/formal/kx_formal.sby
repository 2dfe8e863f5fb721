# ============================================================================
# kx_formal.sby : Proofs of kx_top at the formal size
# ============================================================================

# The earliest full log is complete in step 10, because its entry must be
# allocated by a commit in step 5 before three blocks of two hits respond in
# steps 8 to 10. A redirect in step 10 then rewinds all 6 records, and the
# first quiet point after it, where the counts are compared, is step 15.
# The rewind task keeps the inputs free up to step 10 and idle from step 11,
# and its depth of 16 includes that quiet point.

[tasks]
rewind  logset window
log     logset bmc
share   shareset bmc
reach   logset cover

[options]
window: mode bmc
window: depth 16
bmc: mode bmc
log: depth 12
share: depth 11
cover: mode cover
cover: depth 17
timeout 1200
multiclock off

[engines]
window: abc bmc3
bmc: abc bmc3
cover: smtbmc yices

[script]
rewind: read_slang -D FORMAL -D FV_P_COUNT -D FV_P_PROGRESS -D FV_WINDOW=11 -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
log: read_slang -D FORMAL -D FV_P_FIFO -D FV_P_COUNT -D FV_P_PROGRESS -D FV_NO_APB -D FV_NO_FLUSH -D FV_FEW_PC -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
share: read_slang -D FORMAL -D FV_P_QUOTA -D FV_P_UNIQUE -D FV_P_ISOLATION -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
reach: read_slang -D FORMAL -D FV_WINDOW=11 -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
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
