# ============================================================================
# kx_uc_prove.sby : Proofs of kx_uc_top at 2 sets
# ============================================================================

# The prove tasks are k-induction proofs over every input of the harness
# under the input rules. Each task carries the invariants of kx_uc_fv_inv.sv
# that its induction step needs, and every invariant is asserted and proved
# with it. Bitwuzla is used because yices did not finish the induction step
# of partition within ten minutes.
#
# The reach tasks show that the harness leaves the traffic the proofs are
# about. reach_port keeps every input free. reach_run keeps one window and
# no kill or redirect, so that a 3-line install in both-active mode (step 9),
# a mode kill of a line placed by a single owner and a third response of one
# request (step 15) fall within depth 17. Their traces are not written,
# because a trace of the whole design takes minutes.

[tasks]
partition prove
unique prove
whole prove
inv prove
stale prove
fresh prove
rsp prove
held prove
reach_port cover
reach_run cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
reach_port: depth 9
reach_run: depth 17
cover: vcd off
multiclock off
timeout 2100

[engines]
smtbmc bitwuzla

[script]
partition: read_slang -D FORMAL -D FV_P_PARTITION -D FV_I_MODE -D FV_I_QUEUE -D FV_I_INSTALL -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
unique:    read_slang -D FORMAL -D FV_P_UNIQUE -D FV_I_MODE -D FV_I_QUEUE -D FV_I_INSTALL -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
whole:     read_slang -D FORMAL -D FV_P_WHOLE -D FV_I_UNIQUE -D FV_I_MODE -D FV_I_QUEUE -D FV_I_INSTALL -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
inv:       read_slang -D FORMAL -D FV_P_INV -D FV_I_MODE -D FV_I_QUEUE -D FV_I_INSTALL -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
stale:     read_slang -D FORMAL -D FV_P_STALE -D FV_I_MODE -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
fresh:     read_slang -D FORMAL -D FV_P_FRESH -D FV_I_FRESH -D FV_I_MODE -D FV_I_QUEUE -D FV_I_INSTALL -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
rsp:       read_slang -D FORMAL -D FV_P_RSP -D FV_I_RSP -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
reach_port: read_slang -D FORMAL -D FV_COVER_PORT -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
reach_run: read_slang -D FORMAL -D FV_COVER_RUN -D FV_REACH_RUN -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
held:      read_slang -D FORMAL -D FV_P_HELD -D FV_I_RSP -D FV_I_HELD -D FV_I_UNIQUE -D FV_I_MODE -D FV_I_QUEUE -D FV_I_INSTALL -f rtl/uc/kx_uc.f kx_uc_fv_props.sv kx_uc_fv_inv.sv kx_uc_fv_top.sv --top kx_uc_fv_top
prep -top kx_uc_fv_top
memory_map
splitcells
splitnets
opt_clean
opt -fast
setundef -anyseq

[files]
rtl rtl
kx_uc_fv_props.sv dv/uc/formal/kx_uc_fv_props.sv
kx_uc_fv_inv.sv dv/uc/formal/kx_uc_fv_inv.sv
kx_uc_fv_top.sv dv/uc/formal/kx_uc_fv_top.sv
