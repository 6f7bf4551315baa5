# ============================================================================
# tdmc_dpath.sby : write and read data path proofs
# ============================================================================
[tasks]
dpath_p0_kind   p0 kind
dpath_p1_kind   p1 kind
dpath_p2_kind   p2 kind
dpath_p3_kind   p3 kind
dpath_p1_cover  p1 cover

[options]
kind: mode prove
kind: depth 5
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
p0: read_slang -D FORMAL -G WRLAT=10 -G WRDATA=0 -G RDDATA_EN=5 -G RDLAT=5 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_cmd_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_wbuf_shadow.sv tdmc_cas_delay.sv tdmc_phase_align.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_dbi_rd.sv tdmc_enc_apply.sv tdmc_wpath.sv tdmc_dec_secded.sv tdmc_dec_byteinv.sv tdmc_dec_wordinv.sv tdmc_dec_syndrome.sv tdmc_dec_correct.sv tdmc_rpath_capture.sv tdmc_rpath.sv tdmc_dpath_formal.sv --top tdmc_dpath_formal
p1: read_slang -D FORMAL -G WRLAT=9 -G WRDATA=2 -G RDDATA_EN=6 -G RDLAT=1 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_cmd_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_wbuf_shadow.sv tdmc_cas_delay.sv tdmc_phase_align.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_dbi_rd.sv tdmc_enc_apply.sv tdmc_wpath.sv tdmc_dec_secded.sv tdmc_dec_byteinv.sv tdmc_dec_wordinv.sv tdmc_dec_syndrome.sv tdmc_dec_correct.sv tdmc_rpath_capture.sv tdmc_rpath.sv tdmc_dpath_formal.sv --top tdmc_dpath_formal
p2: read_slang -D FORMAL -G WRLAT=12 -G WRDATA=0 -G RDDATA_EN=7 -G RDLAT=1 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_cmd_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_wbuf_shadow.sv tdmc_cas_delay.sv tdmc_phase_align.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_dbi_rd.sv tdmc_enc_apply.sv tdmc_wpath.sv tdmc_dec_secded.sv tdmc_dec_byteinv.sv tdmc_dec_wordinv.sv tdmc_dec_syndrome.sv tdmc_dec_correct.sv tdmc_rpath_capture.sv tdmc_rpath.sv tdmc_dpath_formal.sv --top tdmc_dpath_formal
p3: read_slang -D FORMAL -G WRLAT=13 -G WRDATA=0 -G RDDATA_EN=8 -G RDLAT=1 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_cmd_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_wbuf_shadow.sv tdmc_cas_delay.sv tdmc_phase_align.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_dbi_rd.sv tdmc_enc_apply.sv tdmc_wpath.sv tdmc_dec_secded.sv tdmc_dec_byteinv.sv tdmc_dec_wordinv.sv tdmc_dec_syndrome.sv tdmc_dec_correct.sv tdmc_rpath_capture.sv tdmc_rpath.sv tdmc_dpath_formal.sv --top tdmc_dpath_formal
hierarchy -top tdmc_dpath_formal
proc
cutpoint w:u_wpath.g_check*.u_check.hsiao_check w:u_wpath.g_check*.u_check.byte_flag w:u_wpath.g_check*.u_check.word_flag w:u_wpath.g_check*.u_check.sec_check w:u_wpath.g_apply*.u_apply.bus w:u_wpath.g_apply*.u_apply.dbi_n w:u_rpath.g_syndrome*.u_syndrome.stored w:u_rpath.g_syndrome*.u_syndrome.hsiao_syndrome w:u_rpath.g_syndrome*.u_syndrome.sec_syndrome w:u_rpath.g_syndrome*.u_syndrome.contra w:u_rpath.g_correct*.u_correct.data w:u_rpath.g_correct*.u_correct.status w:u_rpath.g_correct*.u_correct.syndrome
prep -top tdmc_dpath_formal

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_cfg_if.sv
../../rtl/tdmc_cmd_if.sv
../../rtl/tdmc_wdata_if.sv
../../rtl/tdmc_rd_result_if.sv
tdmc_wbuf_shadow.sv
../../rtl/tdmc_cas_delay.sv
../../rtl/tdmc_phase_align.sv
../../rtl/tdmc_popcount.sv
../../rtl/tdmc_enc_secded.sv
../../rtl/tdmc_enc_sec.sv
../../rtl/tdmc_enc_byteinv.sv
../../rtl/tdmc_enc_wordinv.sv
../../rtl/tdmc_enc_check.sv
../../rtl/tdmc_dbi_wr.sv
../../rtl/tdmc_dbi_rd.sv
../../rtl/tdmc_enc_apply.sv
../../rtl/tdmc_wpath.sv
../../rtl/tdmc_dec_secded.sv
../../rtl/tdmc_dec_byteinv.sv
../../rtl/tdmc_dec_wordinv.sv
../../rtl/tdmc_dec_syndrome.sv
../../rtl/tdmc_dec_correct.sv
../../rtl/tdmc_rpath_capture.sv
../../rtl/tdmc_rpath.sv
tdmc_dpath_formal.sv
