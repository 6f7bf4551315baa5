# ============================================================================
# tdmc_port.sby : port front end read order and data proofs
# ============================================================================
[tasks]
port_order_bmc   order bmc
port_data_bmc    data bmc
port_cover       order cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D FORMAL -D PORT_ORDER_ONLY tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
data: read_slang -D FORMAL tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
prep -top tdmc_port_formal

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
tdmc_port_formal.sv
