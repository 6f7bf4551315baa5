# ============================================================================
# tdmc_admit.sby : admission free entry and grant proofs
# ============================================================================
[tasks]
admit_kind

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_admit_if.sv tdmc_admit_quota.sv tdmc_admit_arb.sv tdmc_qos_bucket.sv tdmc_admit.sv tdmc_admit_formal.sv --top tdmc_admit_formal
prep -top tdmc_admit_formal

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_cfg_if.sv
../../rtl/tdmc_line_req_if.sv
../../rtl/tdmc_admit_if.sv
../../rtl/tdmc_admit_quota.sv
../../rtl/tdmc_admit_arb.sv
../../rtl/tdmc_qos_bucket.sv
../../rtl/tdmc_admit.sv
tdmc_admit_formal.sv
