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
# An output port that feeds another unit is driven from a register, through a
# voter or a few gates at most, and every input port meets a register, of
# another unit or of the chip's neighbour on the same clock, the synchronized
# resets included. As at the top level, the far side of a port is given 30% of
# the period and the minimum delays take its registers as switching at the
# clock edge. Ports that are pins of the top level carry the top's own budget.
#
# A path from an input port straight through a unit to an output port is
# given the rest of the period, 40%. It holds at the top only because both of
# its ends are registers or pins, as for the monitor's registered read data
# and error, which pag_wstore takes to prdata and pslverr beside psel and
# penable.
#
# The exception known is seq_wstore_bank_count, a count of frames per weight
# bank over the sequencer's descriptors, which is driven by logic. pag_wstore
# takes it to pslverr, to its bank write check and to the BANK_COUNT read, so
# the unit layouts do not bound those paths.
set io_share_max 0.30
set io_share_min 0.00

set unit_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max [expr {$clk_period * $io_share_max}] $unit_inputs
set_input_delay  -clock clk -min [expr {$clk_period * $io_share_min}] $unit_inputs
set_output_delay -clock clk -max [expr {$clk_period * $io_share_max}] [all_outputs]
set_output_delay -clock clk -min [expr {$clk_period * $io_share_min}] [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $unit_inputs
set_load 0.006 [all_outputs]
