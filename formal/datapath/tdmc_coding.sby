# ============================================================================
# tdmc_coding.sby : encode, device and decode proofs of one beat
# ============================================================================
[tasks]
secded_rdbi
secded_nordbi
byteinv_rdbi
byteinv_nordbi
wordinv_rdbi
wordinv_nordbi
raw_rdbi
raw_nordbi

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
secded_rdbi: read_slang -D FORMAL tdmc_pkg.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_enc_apply.sv tdmc_dbi_rd.sv tdmc_dec_syndrome.sv tdmc_dec_secded.sv tdmc_dec_wordinv.sv tdmc_dec_byteinv.sv tdmc_dec_correct.sv tdmc_coding_formal.sv --top tdmc_coding_formal -G MODE_SEL=0 -G RD_DBI_SEL=1
secded_nordbi: read_slang -D FORMAL tdmc_pkg.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_enc_apply.sv tdmc_dbi_rd.sv tdmc_dec_syndrome.sv tdmc_dec_secded.sv tdmc_dec_wordinv.sv tdmc_dec_byteinv.sv tdmc_dec_correct.sv tdmc_coding_formal.sv --top tdmc_coding_formal -G MODE_SEL=0 -G RD_DBI_SEL=0
byteinv_rdbi: read_slang -D FORMAL tdmc_pkg.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_enc_apply.sv tdmc_dbi_rd.sv tdmc_dec_syndrome.sv tdmc_dec_secded.sv tdmc_dec_wordinv.sv tdmc_dec_byteinv.sv tdmc_dec_correct.sv tdmc_coding_formal.sv --top tdmc_coding_formal -G MODE_SEL=1 -G RD_DBI_SEL=1
byteinv_nordbi: read_slang -D FORMAL tdmc_pkg.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_enc_apply.sv tdmc_dbi_rd.sv tdmc_dec_syndrome.sv tdmc_dec_secded.sv tdmc_dec_wordinv.sv tdmc_dec_byteinv.sv tdmc_dec_correct.sv tdmc_coding_formal.sv --top tdmc_coding_formal -G MODE_SEL=1 -G RD_DBI_SEL=0
wordinv_rdbi: read_slang -D FORMAL tdmc_pkg.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_enc_apply.sv tdmc_dbi_rd.sv tdmc_dec_syndrome.sv tdmc_dec_secded.sv tdmc_dec_wordinv.sv tdmc_dec_byteinv.sv tdmc_dec_correct.sv tdmc_coding_formal.sv --top tdmc_coding_formal -G MODE_SEL=2 -G RD_DBI_SEL=1
wordinv_nordbi: read_slang -D FORMAL tdmc_pkg.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_enc_apply.sv tdmc_dbi_rd.sv tdmc_dec_syndrome.sv tdmc_dec_secded.sv tdmc_dec_wordinv.sv tdmc_dec_byteinv.sv tdmc_dec_correct.sv tdmc_coding_formal.sv --top tdmc_coding_formal -G MODE_SEL=2 -G RD_DBI_SEL=0
raw_rdbi: read_slang -D FORMAL tdmc_pkg.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_enc_apply.sv tdmc_dbi_rd.sv tdmc_dec_syndrome.sv tdmc_dec_secded.sv tdmc_dec_wordinv.sv tdmc_dec_byteinv.sv tdmc_dec_correct.sv tdmc_coding_formal.sv --top tdmc_coding_formal -G MODE_SEL=3 -G RD_DBI_SEL=1
raw_nordbi: read_slang -D FORMAL tdmc_pkg.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_enc_apply.sv tdmc_dbi_rd.sv tdmc_dec_syndrome.sv tdmc_dec_secded.sv tdmc_dec_wordinv.sv tdmc_dec_byteinv.sv tdmc_dec_correct.sv tdmc_coding_formal.sv --top tdmc_coding_formal -G MODE_SEL=3 -G RD_DBI_SEL=0
prep -top tdmc_coding_formal

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_popcount.sv
../../rtl/tdmc_enc_secded.sv
../../rtl/tdmc_enc_sec.sv
../../rtl/tdmc_enc_byteinv.sv
../../rtl/tdmc_enc_wordinv.sv
../../rtl/tdmc_enc_check.sv
../../rtl/tdmc_dbi_wr.sv
../../rtl/tdmc_enc_apply.sv
../../rtl/tdmc_dbi_rd.sv
../../rtl/tdmc_dec_syndrome.sv
../../rtl/tdmc_dec_secded.sv
../../rtl/tdmc_dec_wordinv.sv
../../rtl/tdmc_dec_byteinv.sv
../../rtl/tdmc_dec_correct.sv
tdmc_coding_formal.sv
