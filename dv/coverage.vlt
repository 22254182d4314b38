// ============================================================================
// coverage.vlt  Code coverage limited to the design
// ============================================================================
`verilator_config

// Line and branch points of the testbench and the bound checkers are not
// counted. Their cover properties and covergroups are kept.
coverage_off -file "dv/*"
coverage_off -file "rtl/*_assert.sv"
