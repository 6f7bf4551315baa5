# ============================================================================
# tdmc_port.sby : port front end read order and data proofs
# ============================================================================
[tasks]
port_order_bmc       bmc short read_order
port_data_bmc        bmc short read_data
port_cover           cover read_order
port_rd_small_kind   kind read_inv_small
port_rd_data_small_kind kind read_inv_data_small
port_rd_live_kind    live read_live
port_rd_live_cover   cover read_live
port_rd_live4_kind   live read_live4

[options]
bmc: mode bmc
short: depth 10
cover: mode cover
cover: depth 10
kind: mode prove
kind: depth 2
live: mode prove
live: depth 2
read_live4: timeout 3000

[engines]
bmc: abc bmc3
cover: smtbmc yices
kind: smtbmc bitwuzla
live: smtbmc yices

[script]
read_order: read_slang -D FORMAL -D PORT_ORDER_ONLY tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
read_data: read_slang -D FORMAL tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
# The bounded response runs the port at 2 transactions and 4 read slots in a
# fair environment, the other small tasks at 4 transactions and 8 read slots
read_live: read_slang -D FORMAL -D PORT_ORDER_ONLY -D PORT_RD_INV -D PORT_FAIR -D PORT_LIVE -G OUTSTANDING=2 -G LINES=4 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
read_live4: read_slang -D FORMAL -D PORT_ORDER_ONLY -D PORT_RD_INV -D PORT_FAIR -D PORT_LIVE -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
read_inv_small: read_slang -D FORMAL -D PORT_ORDER_ONLY -D PORT_RD_INV -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
read_inv_data_small: read_slang -D FORMAL -D PORT_RD_INV -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_formal.sv --top tdmc_port_formal
prep -top tdmc_port_formal
# The queue memories are proved as flops
kind: memory_map
kind: opt_clean
live: memory_map
live: opt_clean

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
