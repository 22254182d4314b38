// ============================================================================
// coverage_top.vlt  Code coverage of the top-level testbench images
// ============================================================================
`verilator_config

// As in coverage.vlt. The common cells are counted in their unit tests only,
// because their instances in the triplicated state would grow the C++ of
// every top-level image by about a third.
coverage_off -file "dv/*"
coverage_off -file "rtl/*_assert.sv"
coverage_off -file "rtl/common/*"
