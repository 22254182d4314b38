# =============================================================================
# pag_top.sdc  Timing constraints of the Pagosa-AE top level
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Input, core and link share one 64 MHz clock.
set clk_period 15.625

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Every data port meets a register of a neighbouring block on the same clock.
# That block is given 30% of the period for its clock-to-output, logic and the
# wire to our pin, or for the wire, logic and setup behind our output, so that
# both sides can close without a budget of their own. The minimum delays take
# the neighbour's registers as launching and capturing at the clock edge with
# no hold margin of their own.
set io_share_max 0.30
set io_share_min 0.00

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay  -clock clk -max [expr {$clk_period * $io_share_max}] $data_inputs
set_input_delay  -clock clk -min [expr {$clk_period * $io_share_min}] $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * $io_share_max}] [all_outputs]
set_output_delay -clock clk -min [expr {$clk_period * $io_share_min}] [all_outputs]

# Inputs are driven by a mid-size buffer and outputs drive a few gate loads.
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# rst_n asserts asynchronously and reaches the design only through the reset
# synchronizer, whose released outputs are timed to clk. The path from the pin
# into the synchronizer's clear inputs has no clock relation, so it is cut.
set_false_path -from [get_ports rst_n]

# Reads of the reference SRAMs must keep 1 ns to spare for layout. Their data
# arrive late in the cycle and pass SECDED before the line outputs, and
# synthesis would otherwise spend the spare time of these paths on area. The
# slack reported for them counts against a period 1 ns shorter.
set_max_delay [expr {$clk_period - 1.0}] -from [get_cells {u_refstore/u_bank*}]
