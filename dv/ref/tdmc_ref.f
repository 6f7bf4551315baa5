dv/ref/tdmc_ref_codec_pkg.sv
+incdir+dv/fw
dv/fw/tdmc_fw_pkg.sv
dv/ref/tdmc_ref_pkg.sv
dv/tests/tdmc_scenario_pkg.sv
