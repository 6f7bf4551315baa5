# ============================================================================
# tdmc_wbuf.sby : port write buffer proofs
# ============================================================================
[tasks]
wbuf_kind   kind
wbuf_cover  cover

[options]
kind: mode prove
kind: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL tdmc_pkg.sv tdmc_ram_1r1w.sv tdmc_port_wbuf.sv tdmc_wbuf_shadow.sv tdmc_wbuf_formal.sv --top tdmc_wbuf_formal
prep -top tdmc_wbuf_formal

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_ram_1r1w.sv
../../rtl/tdmc_port_wbuf.sv
tdmc_wbuf_shadow.sv
tdmc_wbuf_formal.sv
