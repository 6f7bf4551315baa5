`verilator_config
// ============================================================================
// tdmc_pnr_waivers.vlt : Verilator waivers of the layout wrappers
// ============================================================================

// A unit laid out alone uses only part of the package constants.
lint_off -rule UNUSEDPARAM -file "*/tdmc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/tdmc_csr_pkg.sv"

// A unit reads only its own fields of the shared buses. The other fields
// still reach the wrapper ports, because the wrapper has the unit ports of
// the top level.
lint_off -rule UNUSEDSIGNAL -file "*/tdmc_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tdmc_cmd_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tdmc_rd_result_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tdmc_line_req_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tdmc_wdata_if.sv"
