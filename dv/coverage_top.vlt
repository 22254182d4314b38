// ============================================================================
// coverage_top.vlt  Code coverage without the common cells
// ============================================================================
`verilator_config

// As in coverage.vlt. The common cells are counted in their own unit tests
// only, because their instances in the triplicated state would grow the C++
// of the top-level images by about a third.
coverage_off -file "dv/*"
coverage_off -file "rtl/*_assert.sv"
coverage_off -file "rtl/common/*"
