// =============================================================================
// lint_waivers.vlt
// Lint waivers for Verilator, each with its reason
// =============================================================================

`verilator_config

// One waiver a line, narrowed by -file and -lines, with the reason beside it
