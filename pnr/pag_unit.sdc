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
# Every port of a unit meets a register of another unit or of the chip's
# neighbour on the same clock, the synchronized resets included. As at the
# top level, the far side is given 30% of the period and the minimum delays
# take its registers as switching at the clock edge.
set io_share_max 0.30
set io_share_min 0.00

set unit_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max [expr {$clk_period * $io_share_max}] $unit_inputs
set_input_delay  -clock clk -min [expr {$clk_period * $io_share_min}] $unit_inputs
set_output_delay -clock clk -max [expr {$clk_period * $io_share_max}] [all_outputs]
set_output_delay -clock clk -min [expr {$clk_period * $io_share_min}] [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $unit_inputs
set_load 0.006 [all_outputs]
