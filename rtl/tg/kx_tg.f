+incdir+rtl/tg
rtl/tg/kx_tg_hash.v
rtl/tg/kx_tg_hist_fold.v
rtl/tg/kx_tg_hist.v
rtl/tg/kx_tg_ram.v
rtl/tg/kx_tg_bank.v
rtl/tg/kx_tg_base.v
rtl/tg/kx_tg_meta.v
rtl/tg/kx_tg_pred_slot.v
rtl/tg/kx_tg_pred.v
rtl/tg/kx_tg_update_slot.v
rtl/tg/kx_tg_update.v
rtl/tg/kx_tg_regs.v
rtl/tg/kx_tg_top.v
