+incdir+rtl/tg
rtl/tg/chk/kx_tg_hist_chk.sv
rtl/tg/chk/kx_tg_bank_chk.sv
rtl/tg/chk/kx_tg_base_chk.sv
rtl/tg/chk/kx_tg_meta_chk.sv
rtl/tg/chk/kx_tg_pred_chk.sv
rtl/tg/chk/kx_tg_update_chk.sv
rtl/tg/chk/kx_tg_regs_chk.sv
rtl/tg/chk/kx_tg_top_chk.sv
