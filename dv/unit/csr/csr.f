rtl/tdmc_pkg.sv
rtl/tdmc_cfg_if.sv
rtl/tdmc_line_req_if.sv
rtl/tdmc_wdata_if.sv
rtl/tdmc_rd_result_if.sv
rtl/tdmc_sync2.sv
rtl/tdmc_csr_pkg.sv
rtl/tdmc_apb_slave.sv
rtl/tdmc_csr_bridge.sv
rtl/tdmc_csr_decode.sv
rtl/tdmc_csr_regs.sv
rtl/tdmc_csr.sv
rtl/tdmc_errmgr.sv
rtl/tdmc_ram_1r1w.sv
rtl/tdmc_scrub.sv
rtl/tdmc_popcount.sv
rtl/tdmc_profiler.sv
rtl/chk/tdmc_csr_chk.sv
rtl/chk/tdmc_csr_bind.sv
rtl/chk/tdmc_scrub_chk.sv
rtl/chk/tdmc_scrub_bind.sv
rtl/chk/tdmc_profiler_chk.sv
rtl/chk/tdmc_profiler_bind.sv
dv/unit/csr/tdmc_csr_tb.sv
