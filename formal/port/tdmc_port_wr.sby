# ============================================================================
# tdmc_port_wr.sby : port front end write side proofs
# ============================================================================
[tasks]
port_wr_kind    kind lines
port_b_kind     kind bresp

[options]
kind: mode prove
kind: depth 2

[engines]
smtbmc yices

[script]
lines: read_slang -D FORMAL tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_wr_formal.sv --top tdmc_port_wr_formal
bresp: read_slang -D FORMAL -D PORT_WR_B tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_wr_formal.sv --top tdmc_port_wr_formal
prep -top tdmc_port_wr_formal
# The queue memories are proved as flops
memory_map
opt_clean

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_cfg_if.sv
../../rtl/tdmc_line_req_if.sv
../../rtl/tdmc_wdata_if.sv
../../rtl/tdmc_rd_result_if.sv
../../rtl/tdmc_ram_1r1w.sv
../../rtl/tdmc_port_step.sv
../../rtl/tdmc_port_burst.sv
../../rtl/tdmc_port_rd.sv
../../rtl/tdmc_port_rob.sv
../../rtl/tdmc_port_wr.sv
../../rtl/tdmc_port_wbuf.sv
../../rtl/tdmc_port_bresp.sv
../../rtl/tdmc_port_excl.sv
../../rtl/tdmc_port.sv
tdmc_port_wr_formal.sv
