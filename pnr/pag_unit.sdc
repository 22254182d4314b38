# =============================================================================
# pag_unit.sdc  Timing constraints of one unit laid out alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 15.625

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# The far side of every port is given 30% of the period, as at the top level,
# and the minimum delays take its registers as switching at the clock edge.
# Ports that are pins of the top level carry the top's own budget. This bounds
# a path between units only where one end of it at the port is a register, or
# a voter or a few gates behind one, as the monitor's read data and error are
# for the APB read path. A path from an input port straight through a unit to
# an output port is given the rest of the period, 40%, which holds at the top
# only where both of its ends are registers or pins.
#
# Some ports carry logic on both sides, or pass through a unit: the input
# unit's s_axis_tready and descriptor valid, the sequencer's event ready, and
# the sequencer's frame count per weight bank, which pag_wstore takes to
# pslverr, its bank write check and the BANK_COUNT read. Those paths are
# bounded only by the timing of the whole top in synthesis.
set io_share_max 0.30
set io_share_min 0.00

set unit_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max [expr {$clk_period * $io_share_max}] $unit_inputs
set_input_delay  -clock clk -min [expr {$clk_period * $io_share_min}] $unit_inputs
set_output_delay -clock clk -max [expr {$clk_period * $io_share_max}] [all_outputs]
set_output_delay -clock clk -min [expr {$clk_period * $io_share_min}] [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $unit_inputs
set_load 0.006 [all_outputs]
