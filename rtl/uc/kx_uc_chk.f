+incdir+rtl/uc
rtl/uc/chk/kx_uc_tag_chk.sv
rtl/uc/chk/kx_uc_lookup_chk.sv
rtl/uc/chk/kx_uc_rsp_chk.sv
rtl/uc/chk/kx_uc_fill_chk.sv
rtl/uc/chk/kx_uc_install_chk.sv
rtl/uc/chk/kx_uc_inval_chk.sv
rtl/uc/chk/kx_uc_ram_chk.sv
rtl/uc/chk/kx_uc_regs_chk.sv
rtl/uc/chk/kx_uc_top_chk.sv
