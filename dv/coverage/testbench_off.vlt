// =============================================================================
// testbench_off.vlt
// Coverage of the RTL only
// =============================================================================

`verilator_config

coverage_off -file "*/dv/*"
