`verilator_config
// ============================================================================
// tdmc_tb_lint.vlt : Verilator waivers for the testbench
// ============================================================================

// Class members and interface signals are read and written through class
// handles and virtual interfaces, which the usage analysis does not follow,
// and the models take DRAM coordinates as int and use their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/models/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/bfm/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNDRIVEN -file "*dv/models/*"
lint_off -rule UNDRIVEN -file "*dv/bfm/*"
lint_off -rule UNDRIVEN -file "*dv/tb/*"

// Small record and helper classes share the file of the class they serve
lint_off -rule DECLFILENAME -file "*dv/models/tdmc_ddr4_records.sv"
lint_off -rule DECLFILENAME -file "*dv/models/tdmc_dfi_phy_model.sv"
lint_off -rule DECLFILENAME -file "*dv/models/tdmc_model_selftest.sv"
lint_off -rule DECLFILENAME -file "*dv/bfm/tdmc_axi_master.sv"
lint_off -rule DECLFILENAME -file "*dv/bfm/tdmc_apb_master.sv"
lint_off -rule DECLFILENAME -file "*dv/tb/tdmc_sched_stats.sv"

// The package holds constants of units the testbench does not drive
lint_off -rule UNUSEDPARAM -file "*rtl/tdmc_pkg.sv"
