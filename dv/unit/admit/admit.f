rtl/tdmc_pkg.sv
rtl/tdmc_cfg_if.sv
rtl/tdmc_line_req_if.sv
rtl/tdmc_admit_if.sv
rtl/tdmc_queue_if.sv
rtl/tdmc_qos_bucket.sv
rtl/tdmc_admit_quota.sv
rtl/tdmc_admit_arb.sv
rtl/tdmc_admit.sv
rtl/tdmc_map_decode.sv
rtl/tdmc_region_lut.sv
rtl/tdmc_hazard.sv
rtl/tdmc_addr_map.sv
rtl/chk/tdmc_admit_chk.sv
rtl/chk/tdmc_admit_bind.sv
rtl/chk/tdmc_hazard_chk.sv
rtl/chk/tdmc_hazard_bind.sv
dv/unit/admit/tdmc_admit_harness.sv
dv/unit/admit/tdmc_admit_tb.sv
