rtl/tdmc_pnr_timing.sv
rtl/tdmc_pnr_rpath.sv
rtl/tdmc_pnr_profiler.sv
rtl/tdmc_pnr_regs.sv
rtl/tdmc_pnr_wpath.sv
rtl/tdmc_pnr_port.sv
rtl/tdmc_pnr_sched.sv
rtl/tdmc_pnr_admit.sv
rtl/tdmc_pnr_maint.sv
