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
prove_quota      quota kind shared
prove_unique     unique kind shared
prove_isolation  isolation kind shared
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
timeout 3600
multiclock off

# isolation runs on bitwuzla, which takes its induction step in well under
# half the CPU time of yices. quota and unique stay on yices, on which they
# take half the time that they take on bitwuzla.
[engines]
quota: smtbmc yices
unique: smtbmc yices
isolation: smtbmc bitwuzla
fifo_inv: smtbmc yices
fifo_both: smtbmc yices
pdr: abc pdr

[script]
# The prove tasks start from the common model of kx_fv_share.ys, which make
# builds beside the task folders, and keep only their own checks.
shared:      read_rtlil ../../share_base.il
quota:       chformal -remove c:*u_fv_props.a_unique c:*u_fv_props.a_isolation t:$check a:src=*kx_fv_inv.sv* %i c:*u_fv_inv.a_ctrl_active c:*u_fv_inv.a_quota %u c:*u_fv_inv.a_domain %u c:*u_fv_inv.a_mode_flush %u c:*u_fv_inv.a_held %u c:*u_fv_inv.a_row_quota %u %d
unique:      chformal -remove c:*u_fv_props.a_quota c:*u_fv_props.a_isolation t:$check a:src=*kx_fv_inv.sv* %i c:*u_fv_inv.a_rows_unique %d
isolation:   chformal -remove c:*u_fv_props.a_quota c:*u_fv_props.a_unique c:*u_fv_inv.a_mode_flush c:*u_fv_inv.a_held c:*u_fv_inv.a_row_quota c:*u_fv_inv.a_rows_unique
shared:      opt_clean
unique_bare: read_slang -D FORMAL -D FV_P_UNIQUE -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
fifo:        read_slang -D FORMAL -D FV_P_FIFO -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
fifo_inv:    read_slang -D FORMAL -D FV_P_FIFO -D FV_I_LOG -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
fifo_both:   read_slang -D FORMAL -D FV_P_FIFO -D FV_I_LOG -D FV_I_FIFO -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
count:       read_slang -D FORMAL -D FV_P_COUNT -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_inv.sv kx_fv_top.sv --top kx_fv_top
~shared:
prep -top kx_fv_top
# A proof never reads the cover goals, so their logic is removed before it
# is mapped to gates
chformal -cover -remove
opt_clean
memory_map
opt -fast
techmap
opt -fast
# out-of-range reads give x, which the engines need as a free value
setundef -anyseq
--

[files]
rtl rtl
kx_shadow.sv dv/cover/kx_shadow.sv
kx_fv_props.sv dv/formal/kx_fv_props.sv
kx_fv_inv.sv dv/formal/kx_fv_inv.sv
kx_fv_top.sv dv/formal/kx_fv_top.sv
