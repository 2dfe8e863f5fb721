# ============================================================================
# kx_prove.sby : Unbounded proofs of kx_top at the formal size
# ============================================================================

# The prove_ tasks are k-induction proofs over every input of the harness.
# Each carries the strengthening invariants of kx_fv_inv.sv that its
# induction step needs, and every invariant is asserted and proved with it.
# The other tasks were tried and do not close, so they are left out of make
# formal. The pdr tasks time out, and fifo_kind, which adds the log
# invariant of kx_fv_inv.sv, fails in its induction step from a state whose
# records and redirect points do not lie within one FTQ window. fifo_both
# adds the window and commit result invariants for both threads with every
# input free. At depth 3 its induction step was undecided at the time-out,
# and at depth 1 it fails from a state just after reset in which the shadow
# log is cleared while the design still holds records.

[tasks]
prove_quota      quota kind
prove_unique     unique kind
prove_isolation  isolation kind
unique_pdr       unique_bare pdr
fifo_pdr         fifo pdr
count_pdr        count pdr
fifo_kind        fifo_inv kind
fifo_both        fifo_both kind

[options]
mode prove
quota: depth 4
unique: depth 3
isolation: depth 1
fifo_inv: depth 8
fifo_both: depth 3
timeout 2400
multiclock off

# isolation runs on bitwuzla, which takes its induction step in about a
# fifth of the time of yices. quota and unique stay on yices, on which they
# take half the time that they take on bitwuzla.
[engines]
quota: smtbmc yices
unique: smtbmc yices
isolation: smtbmc bitwuzla
fifo_inv: smtbmc yices
fifo_both: smtbmc yices
pdr: abc pdr

[script]
quota:       read_slang -D FORMAL -D FV_P_QUOTA -D FV_I_REGS -D FV_I_HELD -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
unique:      read_slang -D FORMAL -D FV_P_UNIQUE -D FV_I_ROWS -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
isolation:   read_slang -D FORMAL -D FV_P_ISOLATION -D FV_I_REGS -D FV_I_BLOCK -D FV_I_LOOKUP -D FV_I_COMMIT -D FV_I_WRITE -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
unique_bare: read_slang -D FORMAL -D FV_P_UNIQUE -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
fifo:        read_slang -D FORMAL -D FV_P_FIFO -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
fifo_inv:    read_slang -D FORMAL -D FV_P_FIFO -D FV_I_LOG -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
fifo_both:   read_slang -D FORMAL -D FV_P_FIFO -D FV_I_LOG -D FV_I_FIFO -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
count:       read_slang -D FORMAL -D FV_P_COUNT -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
prep -top kx_fv_top
memory_map
opt -fast
techmap
opt -fast
# out-of-range reads give x, which the engines need as a free value
setundef -anyseq

[files]
rtl rtl
kx_shadow.sv dv/cover/kx_shadow.sv
kx_fv_props.sv dv/formal/kx_fv_props.sv
kx_fv_inv.sv dv/formal/kx_fv_inv.sv
kx_fv_top.sv dv/formal/kx_fv_top.sv
