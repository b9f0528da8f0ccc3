// ============================================================================
// amb_sched.vlt : Verilator waivers of the power scheduler build
// ============================================================================

`verilator_config

// The scheduler takes only PWR_UNITS_W from the shared package
lint_off -rule UNUSEDPARAM -file "*amb_pkg.sv"
