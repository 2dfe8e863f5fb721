+incdir+rtl/uc
rtl/uc/kx_uc_tag.v
rtl/uc/kx_uc_lookup_trim.v
rtl/uc/kx_uc_lookup.v
rtl/uc/kx_uc_rsp.v
rtl/uc/kx_uc_fill.v
rtl/uc/kx_uc_install_victim.v
rtl/uc/kx_uc_install.v
rtl/uc/kx_uc_inval.v
rtl/uc/kx_uc_ram.v
rtl/uc/kx_uc_regs.v
rtl/uc/kx_uc_top.v
