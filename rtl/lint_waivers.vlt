// ============================================================================
// lint_waivers.vlt  Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The shared package holds constants for every unit; each module that imports
// it sees the ones it does not use as unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pag_pkg.sv"
