// ============================================================================
// testbench.vlt : coverage builds count the RTL only
// ============================================================================
`verilator_config

// The coverage report reads only the files of rtl/, so line, branch and
// toggle points in the testbench sources are left out of the build. The
// covergroups of the testbench are kept, because coverage_off does not
// remove them.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
