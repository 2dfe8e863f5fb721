# ============================================================================
# kx_mut_inv.sby : The lane 0 flag relations of kx_train, for all depths
# ============================================================================
# kx_train alone at the product size with every input free and any initial
# state. The relations are asserted from the second step on, after the first
# clock edge has loaded the T2 count and its flag together.

[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/kx_train_select.v rtl/kx_train_sub.v rtl/kx_train_lane.v rtl/kx_train_try.v rtl/kx_train_lane1.v rtl/kx_train_stage.v rtl/kx_train_useful.v rtl/kx_train.v kx_mut_train_inv.sv --top kx_train
prep -top kx_train
memory_map
opt -fast
setundef -anyseq

[files]
rtl rtl
kx_mut_train_inv.sv dv/mutants/eq/kx_mut_train_inv.sv
