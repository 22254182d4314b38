// ============================================================================
// lint_waivers.vlt  Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The shared package holds constants for every unit; each module that imports
// it sees the ones it does not use as unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pag_pkg.sv"

// The synchronizer chain is one vector: its last stage drives the internal
// reset while the earlier stages are ordinary data flops.
lint_off -rule SYNCASYNCNET -file "*rtl/common/pag_rst_sync.sv"
