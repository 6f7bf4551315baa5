rtl/tdmc_pkg.sv
rtl/tdmc_cfg_if.sv
rtl/tdmc_cmd_if.sv
rtl/tdmc_maint_if.sv
rtl/tdmc_refresh_zq.sv
rtl/tdmc_refresh_rank.sv
rtl/tdmc_refresh.sv
rtl/tdmc_init_seq.sv
rtl/tdmc_phy_hs.sv
rtl/tdmc_dbi_switch.sv
rtl/tdmc_init.sv
rtl/tdmc_dfi.sv
rtl/chk/tdmc_maint_chk.sv
rtl/chk/tdmc_init_chk.sv
rtl/chk/tdmc_dfi_chk.sv
rtl/chk/tdmc_maint_bind.sv
rtl/chk/tdmc_dfi_bind.sv
rtl/chk/tdmc_dfi_upd_chk.sv
