// ============================================================================
// tdmc_gate.vlt : Verilator waivers for the gate-level testbench build
// ============================================================================
`verilator_config

// Cell timing is not simulated
lint_off -rule SPECIFYIGN
lint_off -rule TIMESCALEMOD
