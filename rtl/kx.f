+incdir+rtl
rtl/kx_table.v
rtl/kx_spec_log.v
rtl/kx_spec_rewind.v
rtl/kx_spec.v
rtl/kx_pred.v
rtl/kx_share.v
rtl/kx_train_select.v
rtl/kx_train_sub.v
rtl/kx_train_lane.v
rtl/kx_train_try.v
rtl/kx_train_lane1.v
rtl/kx_train_stage.v
rtl/kx_train_useful.v
rtl/kx_train.v
rtl/kx_iso.v
rtl/kx_regs.v
rtl/kx_top.v
