# ============================================================================
# cist_unit.sdc : timing constraints of one unit laid out alone
# ============================================================================
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries. The budgets are those of the top level.

set unit $::env(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clk_period   3000
set wrck_period  10000

create_clock -name clk -period $clk_period [get_ports clk_i]

# Port delays are budgets inside the neighbouring unit, counted from the
# clock at its registers. They go on virtual clocks that the router aligns
# with this unit's tree, because the neighbours sit on the same balanced tree.
create_clock -name clk_ports -period $clk_period

# Only the test-access wrapper has the wrapper clock. It is unrelated to clk
# and every crossing goes through the two-flop synchronizers or the
# asynchronous FIFO, so the groups are exclusive.
set wrck_inputs  {}
set wrck_outputs {}

if {$unit eq "cist_wrapper"} {
  create_clock -name wrck -period $wrck_period [get_ports wrck_i]
  create_clock -name wrck_ports -period $wrck_period
  set_clock_groups -asynchronous -group {clk clk_ports} -group {wrck wrck_ports}

  set wrck_inputs  [get_ports {wrst_ni wsi_i select_wir_i capture_wr_i shift_wr_i update_wr_i}]
  set wrck_outputs [get_ports wso_o]
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------

set clock_ports  [get_ports [expr {$unit eq "cist_wrapper" ? {clk_i wrck_i} : {clk_i}}]]
set clk_inputs   [delete_from_list [all_inputs] [concat $clock_ports $wrck_inputs]]
set clk_outputs  [delete_from_list [all_outputs] $wrck_outputs]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set in_max   [expr {0.20 * $clk_period}]
set in_min   50
set out_max  [expr {0.20 * $clk_period}]
set out_min  50

# The resets are synchronous and reach the registers through their data
# pins, so they are timed like any other input.
set_input_delay  -clock clk_ports -max $in_max  $clk_inputs
set_input_delay  -clock clk_ports -min $in_min  $clk_inputs
set_output_delay -clock clk_ports -max $out_max $clk_outputs
set_output_delay -clock clk_ports -min $out_min $clk_outputs

if {$unit eq "cist_wrapper"} {
  set_input_delay  -clock wrck_ports -max [expr {0.20 * $wrck_period}] $wrck_inputs
  set_input_delay  -clock wrck_ports -min 50                           $wrck_inputs
  set_output_delay -clock wrck_ports -max [expr {0.20 * $wrck_period}] $wrck_outputs
  set_output_delay -clock wrck_ports -min 50                           $wrck_outputs
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $clk_inputs $wrck_inputs]
set_load 2.0 [all_outputs]
