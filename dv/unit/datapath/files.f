rtl/tdmc_pkg.sv
rtl/tdmc_cfg_if.sv
rtl/tdmc_cmd_if.sv
rtl/tdmc_wdata_if.sv
rtl/tdmc_rd_result_if.sv
rtl/tdmc_popcount.sv
rtl/tdmc_enc_secded.sv
rtl/tdmc_enc_sec.sv
rtl/tdmc_enc_byteinv.sv
rtl/tdmc_enc_wordinv.sv
rtl/tdmc_enc_check.sv
rtl/tdmc_dbi_wr.sv
rtl/tdmc_enc_apply.sv
rtl/tdmc_dbi_rd.sv
rtl/tdmc_dec_syndrome.sv
rtl/tdmc_dec_secded.sv
rtl/tdmc_dec_wordinv.sv
rtl/tdmc_dec_byteinv.sv
rtl/tdmc_dec_correct.sv
rtl/tdmc_cas_delay.sv
rtl/tdmc_phase_align.sv
rtl/tdmc_wpath.sv
rtl/tdmc_rpath_capture.sv
rtl/tdmc_rpath.sv
rtl/chk/tdmc_datapath_chk.sv
rtl/chk/tdmc_wpath_chk.sv
rtl/chk/tdmc_coding_chk.sv
rtl/chk/tdmc_datapath_bind.sv
rtl/chk/tdmc_coding_bind.sv
dv/unit/datapath/tdmc_datapath_tb.sv
