`verilator_config
// ============================================================================
// amb_cut_tb.vlt : lint waivers of the CUT self-test
// ============================================================================

// The shared package is linted by the project lint, this build uses a few
// of its items only
lint_off -file "*rtl/amb_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*rtl/amb_pkg.sv"
