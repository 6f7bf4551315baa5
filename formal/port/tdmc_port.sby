# ============================================================================
# tdmc_port.sby : port front end read order and data proofs
# ============================================================================
[tasks]
port_order_bmc       bmc short read_order
port_data_bmc        bmc short read_data
port_cover           cover read_order
port_rd_small_kind   kind read_inv_small
port_rd_data_small_kind kind read_inv_data_small
port_rd_bound_bmc    bmc read_fair_small

[options]
bmc: mode bmc
short: depth 10
read_fair_small: depth 100
read_fair_small: timeout 3600
cover: mode cover
cover: depth 10
kind: mode prove
kind: depth 2

[engines]
bmc: abc bmc3
cover: smtbmc yices
kind: smtbmc bitwuzla

[script]
read_order: read_slang -D FORMAL -D PORT_ORDER_ONLY tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
read_data: read_slang -D FORMAL tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
# The small tasks run the port at 4 transactions and 8 read slots, with the
# invariants of the read stream for induction or a fair environment
read_fair_small: read_slang -D FORMAL -D PORT_ORDER_ONLY -D PORT_FAIR -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
read_inv_small: read_slang -D FORMAL -D PORT_ORDER_ONLY -D PORT_RD_INV -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
read_inv_data_small: read_slang -D FORMAL -D PORT_RD_INV -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
prep -top tdmc_port_formal
# The queue memories are proved as flops
kind: memory_map
kind: opt_clean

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
