# =============================================================================
# floorplan.tcl  Reset ports untimed during the floorplan's repair
# =============================================================================

# Until placement buffers them, the reset ports drive every flop of the unit
# on one net and miss the clock by far, which stalls the floorplan's setup
# repair. Their paths are cut for that repair only: the flow sources this
# file before the repair and again after it, before the constraints are
# written for the next step. The reset synchronizer's only reset port is
# rst_n_i.
set reset_ports [get_ports -quiet {rst_n rst_tmr_n* rst_n_i}]

if {![info exists ::reset_ports_cut]} {
  set_false_path -from $reset_ports
  set ::reset_ports_cut 1
} else {
  unset_path_exceptions -from $reset_ports
}
