+incdir+rtl
rtl/chk/kx_table_chk.sv
rtl/chk/kx_spec_chk.sv
rtl/chk/kx_pred_chk.sv
rtl/chk/kx_train_chk.sv
rtl/chk/kx_regs_chk.sv
rtl/chk/kx_top_chk.sv
