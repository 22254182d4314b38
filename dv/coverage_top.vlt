// ============================================================================
// coverage_top.vlt  Code coverage without the common cells
// ============================================================================
`verilator_config

// The common cells are counted in their own unit tests only, because their
// instances in the triplicated state would grow the C++ of the top-level
// images by about a third. Include paths are taken from the repository root.
`include "dv/coverage.vlt"
coverage_off -file "rtl/common/*"
