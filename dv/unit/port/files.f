rtl/tdmc_pkg.sv
rtl/tdmc_cfg_if.sv
rtl/tdmc_line_req_if.sv
rtl/tdmc_wdata_if.sv
rtl/tdmc_rd_result_if.sv
rtl/tdmc_ram_1r1w.sv
rtl/tdmc_port_burst.sv
rtl/tdmc_port_step.sv
rtl/tdmc_port_rd.sv
rtl/tdmc_port_rob.sv
rtl/tdmc_port_wr.sv
rtl/tdmc_port_wbuf.sv
rtl/tdmc_port_bresp.sv
rtl/tdmc_port_excl.sv
rtl/tdmc_port.sv
dv/unit/port/tdmc_port_tb.sv
