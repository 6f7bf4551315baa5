`verilator_config
// ============================================================================
// lint_waivers.vlt : Verilator waivers, each with its reason
// ============================================================================

// The write path reads whole lines: after an RMW merge every line it reads is
// full, so the strobes carried on the buffer read port are not needed there.
lint_off -rule UNUSEDSIGNAL -file "*/tdmc_wdata_if.sv" -match "*rd_strb*"

// The address map needs only the op, line address and buffer index of a
// granted request. The ID, QoS and exclusive fields are used by admission.
lint_off -rule UNUSEDSIGNAL -file "*/tdmc_admit_if.sv" -match "*'req'*"

// In the one-rank proof configuration the second rank's status bits are
// driven but have no reader.
lint_off -rule UNUSEDSIGNAL -file "*/tdmc_maint_if.sv" -match "*pending'[1]*"
