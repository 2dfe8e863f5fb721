# ============================================================================
# kx_tg_hist.sby : Proof of kx_tg_hist at the formal size
# ============================================================================

# k-induction over free inputs under the input rules of the harness. The
# state, fold register and window properties are the invariants that close
# the step, and they are proved along with the rest. The assertions sit in
# clocked blocks and check the state before each edge, so depth 2 is a
# one-step induction. Bitwuzla is used because yices took over ten minutes
# on the induction step.

# The reach task shows that the harness leaves the traffic the proof is
# about: a request right after a repair with history in its folds, a
# redirect during a repair, and both threads repairing at once.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 10
multiclock off
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I rtl/tg rtl/tg/kx_tg_hist_fold.v rtl/tg/kx_tg_hist.v kx_tg_fv_hist.sv --top kx_tg_fv_hist
reach: read_slang -D FV_REACH -I rtl/tg rtl/tg/kx_tg_hist_fold.v rtl/tg/kx_tg_hist.v kx_tg_fv_hist.sv --top kx_tg_fv_hist
prep -top kx_tg_fv_hist
opt_clean
setundef -anyseq

[files]
rtl/tg/kx_tg_params.vh rtl/tg/kx_tg_params.vh
rtl/tg/kx_tg_hist_fold.v rtl/tg/kx_tg_hist_fold.v
rtl/tg/kx_tg_hist.v rtl/tg/kx_tg_hist.v
kx_tg_fv_hist.sv dv/tg/formal/kx_tg_fv_hist.sv
