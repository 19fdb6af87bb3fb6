# ============================================================================
# cist_lbist_top.sdc : timing constraints of the logic BIST subsystem
# ============================================================================
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------

# The partition clocks leave through the clock gates and carry no data
# budget. The partition's scan cells are clocked by them, so the scan ports
# are timed against clk like every other port.
set clk_inputs  [delete_from_list [all_inputs] [get_ports clk_i]]
set clk_outputs [delete_from_list [all_outputs] [get_ports part_clk_o*]]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set in_max   [expr {0.20 * $clk_period}]
set in_min   50
set out_max  [expr {0.20 * $clk_period}]
set out_min  50

# The resets are synchronous and reach the registers through their data
# pins, so they are timed like any other input.
set_input_delay  -clock clk -max $in_max  $clk_inputs
set_input_delay  -clock clk -min $in_min  $clk_inputs
set_output_delay -clock clk -max $out_max $clk_outputs
set_output_delay -clock clk -min $out_min $clk_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $clk_inputs
set_load 2.0 [all_outputs]
