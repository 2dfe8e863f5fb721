# ============================================================================
# kx_mut3.eqy : Mutant row 3 against the product kx_train_lane1
# ============================================================================
# kx_mutants.py runs this in a folder where gold is the product tree and gate
# the mutated copy. Internal names are hidden so that the whole of
# kx_mut_lane1 is one partition compared at its ports.

[gold]
read_slang -I gold/rtl gold/rtl/kx_train_select.v gold/rtl/kx_train_lane.v gold/rtl/kx_train_try.v gold/rtl/kx_train_lane1.v gold/dv/mutants/eq/kx_mut_lane1.sv --top kx_mut_lane1
prep -flatten -top kx_mut_lane1
rename -hide w:* i:* %d o:* %d
opt_clean -purge

[gate]
read_slang -I gate/rtl gate/rtl/kx_train_select.v gate/rtl/kx_train_lane.v gate/rtl/kx_train_try.v gate/rtl/kx_train_lane1.v gate/dv/mutants/eq/kx_mut_lane1.sv --top kx_mut_lane1
prep -flatten -top kx_mut_lane1
rename -hide w:* i:* %d o:* %d
opt_clean -purge

[partition *]
merge *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
