// =============================================================================
// lint_waivers.vlt
// Lint waivers for Verilator, each with its reason
// =============================================================================

`verilator_config

// One waiver a line, narrowed by -file and -lines, with the reason beside it

// The scheduler's head, reservation and DESC take ports are read only by the
// testbench
lint_off -rule PINCONNECTEMPTY -file "*rtl/jk_cabac.v" -match "*empty reference: 'head_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/jk_cabac.v" -match "*empty reference: 'reserve_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/jk_cabac.v" -match "*empty reference: 'desc_take_*"
