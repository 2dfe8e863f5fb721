# ============================================================================
# kx_tg_top.sby : Top-level proofs of Kalix-TG at the small size
# ============================================================================

# The harness defaults are the sizes of TG_SMALL (FTQ_DEPTH=4 IDX_W=3
# BASE_W=4 HIST_W=5 LEN1=2 LEN2=3 LEN3=5 LEN4=8), and the RAM wrappers are
# the behavioural builds. Each task defines the one group of assertions that
# it proves. The assertions sit in clocked blocks and check the state before
# each edge, so depth 2 is a one-step induction.

# lookup_write holds no strengthening invariant, so its induction needs
# depth 3 to span the two registers between the stall decision and the
# bank write. The record and fold tasks carry their invariants in the
# harness. Boolector runs the covers because yices took six minutes and
# bitwuzla over three on the two allocation covers, against under one.

[tasks]
lookup_write
record
folds
reach

[options]
lookup_write: mode prove
lookup_write: depth 3
record: mode prove
record: depth 3
folds: mode prove
folds: depth 2
reach: mode cover
reach: depth 12
multiclock off
timeout 600

[engines]
lookup_write: smtbmc yices
record: smtbmc yices
folds: smtbmc bitwuzla
reach: smtbmc boolector

[script]
lookup_write: read_slang -D FV_LOOKUP_WRITE -f rtl/tg/kx_tg.f kx_tg_fv_top.sv --top kx_tg_fv_top
record: read_slang -D FV_RECORD -f rtl/tg/kx_tg.f kx_tg_fv_top.sv --top kx_tg_fv_top
folds: read_slang -D FV_FOLDS -f rtl/tg/kx_tg.f kx_tg_fv_top.sv --top kx_tg_fv_top
reach: read_slang -D FV_REACH -f rtl/tg/kx_tg.f kx_tg_fv_top.sv --top kx_tg_fv_top
prep -top kx_tg_fv_top
opt_clean
setundef -anyseq

[files]
rtl/tg rtl/tg
kx_tg_fv_top.sv dv/tg/formal/kx_tg_fv_top.sv
