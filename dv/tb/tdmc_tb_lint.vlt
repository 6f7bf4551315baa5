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

// ============================================================================
// Firmware, reference model and tests
// ============================================================================

// A package holds its helper classes, and a test holds the observers and
// callbacks that only it uses
lint_off -rule DECLFILENAME -file "*dv/fw/tdmc_fw_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/ref/tdmc_ref_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/tests/tdmc_scenario_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/tests/tdmc_test_*.sv"

// The firmware register map is listed whole, including registers and bits
// that no test reads
lint_off -rule UNUSEDPARAM -file "*dv/fw/tdmc_fw_regs.svh"

// Class members are read and written through handles from other classes,
// which the usage analysis of Verilator does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/fw/tdmc_fw_pkg.sv"                  -match "*Signal is not*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Signal is not*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_scenario_pkg.sv"         -match "*Signal is not*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_batch_stress.sv"    -match "*Signal is not*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_owner_stress.sv"    -match "*Signal is not*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_refresh_row_conflict.sv" -match "*Signal is not*"
lint_off -rule UNDRIVEN     -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Signal is not driven*"
lint_off -rule UNDRIVEN     -file "*dv/tests/tdmc_test_owner_stress.sv"    -match "*Signal is not driven*"
lint_off -rule UNDRIVEN     -file "*dv/tests/tdmc_test_power.sv"           -match "*Signal is not driven*"

// Ports, ranks, byte values and DRAM coordinates are passed as int, and
// only their low bits are read
lint_off -rule UNUSEDSIGNAL -file "*dv/fw/tdmc_fw_pkg.sv"                  -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_scenario_pkg.sv"         -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_batch_stress.sv"    -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_coding_corners.sv"  -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_excl_vs_partial_write.sv" -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_owner_stress.sv"    -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_perf_random.sv"     -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_phy_handshakes.sv"  -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_profiler.sv"        -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_same_line_storm.sv" -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_scrub_vs_port_write.sv" -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_secded_errors.sv"   -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_sref_exit.sv"       -match "*Bits of function variable*"

// Output arguments that the call must supply but the caller does not need
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Function variable is not used: 'bg'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Function variable is not used: 'ba'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Function variable is not used: 'row'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Function variable is not used: 'col'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Function variable is not used: 'index'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Function variable is not used: 'data'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ref/tdmc_ref_pkg.sv"                -match "*Function variable is not used: 'status'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_profiler.sv"        -match "*Function variable is not used: 'anti'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_profiler.sv"        -match "*Function variable is not used: 'mode'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_profiler.sv"        -match "*Function variable is not used: 'status'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_reset_in_handshake.sv" -match "*Function variable is not used: 'latency'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_residual.sv"        -match "*Function variable is not used: 'index'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_residual.sv"        -match "*Function variable is not used: 'mode'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_same_line_storm.sv" -match "*Function variable is not used: 'data'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_same_line_storm.sv" -match "*Function variable is not used: 'status'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_scrub_vs_port_write.sv" -match "*Function variable is not used: 'index'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_scrub_vs_port_write.sv" -match "*Function variable is not used: 'status'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_scrub_vs_port_write.sv" -match "*Function variable is not used: 'stored'*"

// Arguments of a base method that only the overriding methods read
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_scenario_pkg.sv"         -match "*Function variable is not used: 'gb16'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_scenario_pkg.sv"         -match "*Function variable is not used: 'port'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_scenario_pkg.sv"         -match "*Function variable is not used: 'label'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/tdmc_test_perf_random.sv"     -match "*Function variable is not used: 'label'*"

// Constructor arguments carry the names of the members they set
lint_off -rule VARHIDDEN -file "*dv/fw/tdmc_fw_pkg.sv"                     -match "*upper scope: 'env'"
lint_off -rule VARHIDDEN -file "*dv/ref/tdmc_ref_pkg.sv"                   -match "*upper scope: 'env'"
lint_off -rule VARHIDDEN -file "*dv/ref/tdmc_ref_pkg.sv"                   -match "*upper scope: 'cfg'"
lint_off -rule VARHIDDEN -file "*dv/ref/tdmc_ref_pkg.sv"                   -match "*upper scope: 'txn'"
lint_off -rule VARHIDDEN -file "*dv/ref/tdmc_ref_pkg.sv"                   -match "*upper scope: 'line'"
lint_off -rule VARHIDDEN -file "*dv/ref/tdmc_ref_pkg.sv"                   -match "*upper scope: 'beat'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_scenario_pkg.sv"            -match "*upper scope: 'env'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_scenario_pkg.sv"            -match "*upper scope: 'label'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_scenario_pkg.sv"            -match "*upper scope: 'target'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_coding_corners.sv"     -match "*upper scope: 'cfg'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_owner_stress.sv"       -match "*upper scope: 'env'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_owner_stress.sv"       -match "*upper scope: 'cas'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_perf_random.sv"        -match "*upper scope: 'env'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_perf_random.sv"        -match "*upper scope: 'slots'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_profiler.sv"           -match "*upper scope: 'cfg'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_rc5_refresh_latency_bound.sv" -match "*upper scope: 'env'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_refresh_postpone_limit.sv" -match "*upper scope: 'env'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_residual.sv"           -match "*upper scope: 'cfg'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_same_line_storm.sv"    -match "*upper scope: 'env'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_same_line_storm.sv"    -match "*upper scope: 'cfg'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_sref_exit.sv"          -match "*upper scope: 'env'"

// The line counter restates the port count of the environment, and the
// scrub position task names its output after the line function it shadows
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_scenario_pkg.sv"            -match "*upper scope: 'PORTS'"
lint_off -rule VARHIDDEN -file "*dv/tests/tdmc_test_scrub_vs_port_write.sv" -match "*upper scope: 'line'"
