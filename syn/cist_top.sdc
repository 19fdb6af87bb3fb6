# ============================================================================
# cist_top.sdc : timing constraints of the self-test manager
# ============================================================================
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clk_period   3000
set wrck_period  10000

create_clock -name clk  -period $clk_period  [get_ports clk_i]
create_clock -name wrck -period $wrck_period [get_ports wrck_i]

# ----------------------------------------------------------------------------
# Clock crossing
# ----------------------------------------------------------------------------

# The wrapper clock is unrelated to clk, but some crossing paths must still be
# short. The clk side reads the FIFO slots with no flop between, a Gray
# pointer steps one bit at a time only while its bits arrive close together,
# and the held request fields and the access result are sampled a set number
# of edges after the handshake. Every path between the domains is bounded to
# one clk period, clock latency left out, and has no hold check, because the
# synchronizers and the handshake allow for a sample taken during a change.
set crossing_max $clk_period

foreach {from to} {clk wrck wrck clk} {
  set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $crossing_max
  set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------

set clock_ports   [get_ports {clk_i wrck_i}]
set wrck_inputs   [get_ports {wrst_ni wsi_i wr_select_wir_i wr_capture_i wr_shift_i wr_update_i}]
set wrck_outputs  [get_ports wso_o]
set clk_inputs    [delete_from_list [all_inputs] [concat $clock_ports $wrck_inputs]]
set clk_outputs   [delete_from_list [all_outputs] $wrck_outputs]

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

set_input_delay  -clock wrck -max [expr {0.20 * $wrck_period}] $wrck_inputs
set_input_delay  -clock wrck -min 50                           $wrck_inputs

# The tester samples wso_o on the falling edge of wrck
set_output_delay -clock wrck -clock_fall -max [expr {0.20 * $wrck_period}] $wrck_outputs
set_output_delay -clock wrck -clock_fall -min 50                           $wrck_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $clk_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $wrck_inputs
set_load 2.0 [all_outputs]
