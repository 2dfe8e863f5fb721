# ============================================================================
# kx_formal.sby : Proofs of kx_top at the formal size
# ============================================================================

# The earliest full log is complete in step 10, because its entry must be
# allocated by a commit in step 5 before three blocks of two hits respond in
# steps 8 to 10. A redirect in step 10 then rewinds all 6 records. Ready is
# back and the counts are compared at the first quiet point in step 15, and
# the progress bound of 5 cycles is checked in step 16. A request in step 15
# responds in step 17, its commit in step 18 retires a new record, the
# commit result is compared in step 20 and the counts again at the quiet
# point in step 23.
#
# rewind keeps redirects free up to step 10. From step 11 it allows only one
# request and the commits of its block, and only after a redirect that
# squashed a full FTQ, and every input is idle from step 19. rewind_full runs
# it to depth 24, which includes steps 15, 20 and 23 above, in make
# formal-full, and its last steps are the slowest of every task. rewind, the
# short form of make formal, stops at depth 16, which includes the full
# rewind and the count compare at the quiet point of step 15 but not the
# later commit.
#
# wait keeps thread 0 free up to step 10 and lets thread 1, which never
# requests, redirect in step 11 while a rewind of thread 0 runs. That
# redirect adds its bound of 2 cycles to the 4 that are left of the full
# rewind's 5, so ready must be back in step 18. A full rewind alone has its
# ready check in step 16. The first quiet point after a rewind that waited
# behind a full one is step 17. Its depth is 19, and it carries the progress
# property that rewind leaves out.
#
# log and share keep both threads and their inputs free at every step. The
# full log of one thread is rewound in step 11 at the earliest while the
# other thread holds records, and a redirect of the other thread that
# removes records waits behind a full rewind in step 11 as well. The depth
# of 12 of log includes step 11, but no quiet point or commit after it.
# share runs to depth 11.
#
# reach, reach_wait and reach_both run the cover goals in the scopes of
# rewind, wait and of both threads with one block address and free inputs up
# to step 12. They are not part of make formal.

[tasks]
rewind      logset window rewind_setup
rewind_full logset window rewind_setup
wait       logset bmc
log        logset bmc
share      shareset bmc shared
reach_both logset cover
reach      logset cover
reach_wait logset cover

[options]
window: mode bmc
rewind: depth 16
rewind_full: depth 24
bmc: mode bmc
wait: depth 19
log: depth 12
share: depth 11
reach_both: depth 21
cover: mode cover
reach: depth 24
reach_wait: depth 19
timeout 3600
rewind_full: timeout 7200
multiclock off

# The bounded engines rewrite the logic between registers with &dc2 before
# bmc3, which shortens the slow last frames of rewind and wait severalfold.
# The rewrite keeps every input and register, so a trace still replays on
# the model.
[engines]
window: abc &get -n; &dc2; &put; bmc3
bmc: abc &get -n; &dc2; &put; bmc3
cover: smtbmc yices

[script]
rewind_setup: read_slang -D FORMAL -D FV_P_FIFO -D FV_P_COUNT -D FV_RDR_WINDOW=11 -D FV_WINDOW=19 -D FV_FULL_TAIL -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
wait: read_slang -D FORMAL -D FV_P_COUNT -D FV_P_PROGRESS -D FV_WINDOW=11 -D FV_RDR_WINDOW=12 -D FV_T1_WAIT -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
log: read_slang -D FORMAL -D FV_P_FIFO -D FV_P_COUNT -D FV_P_PROGRESS -D FV_NO_APB -D FV_NO_FLUSH -D FV_FEW_PC -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
reach_both: read_slang -D FORMAL -D FV_NO_APB -D FV_NO_FLUSH -D FV_ONE_PC -D FV_WINDOW=13 -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
reach: read_slang -D FORMAL -D FV_RDR_WINDOW=11 -D FV_WINDOW=19 -D FV_FULL_TAIL -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
reach_wait: read_slang -D FORMAL -D FV_WINDOW=11 -D FV_RDR_WINDOW=12 -D FV_T1_WAIT -D FV_ONE_THREAD -D FV_ONE_PC -D FV_NO_APB -D FV_NO_FLUSH -f rtl/kx.f kx_shadow.sv kx_fv_props.sv kx_fv_top.sv --top kx_fv_top
~shared:
prep -top kx_fv_top
# The bounded tasks never read the cover goals, so their logic is removed
# before it is mapped to gates
~cover: chformal -cover -remove
~cover: opt_clean
memory_map
opt -fast
techmap
opt -fast
# out-of-range reads give x, which the AIGER engines need as a free value
setundef -anyseq
--
# share starts from the common model of kx_fv_share.ys, which make builds
# beside the task folders, and drops the invariants of the prove tasks
shared: read_rtlil ../../share_base.il
shared: chformal -remove t:$check a:src=*kx_fv_inv.sv* %i
shared: opt_clean

[files]
rtl rtl
kx_shadow.sv dv/cover/kx_shadow.sv
kx_fv_props.sv dv/formal/kx_fv_props.sv
kx_fv_top.sv dv/formal/kx_fv_top.sv
