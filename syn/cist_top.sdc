# ============================================================================
# cist_top.sdc : timing constraints of the self-test manager
# ============================================================================
# Times are in picoseconds, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clk_period   3000
set wrck_period  10000

create_clock -name clk  -period $clk_period  [get_ports clk_i]
create_clock -name wrck -period $wrck_period [get_ports wrck_i]

# The wrapper clock is unrelated to clk. Every crossing goes through the
# two-flop synchronizers or the asynchronous FIFO, so the groups are exclusive.
set_clock_groups -asynchronous -group {clk} -group {wrck}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set in_max   [expr {0.20 * $clk_period}]
set in_min   50
set out_max  [expr {0.20 * $clk_period}]
set out_min  50

set clk_inputs [remove_from_collection [all_inputs] [get_ports {clk_i wrck_i sys_rst_ni mgr_rst_ni wrst_ni wsi_i wr_select_wir_i wr_capture_i wr_shift_i wr_update_i}]]
set clk_outputs [remove_from_collection [all_outputs] [get_ports {wso_o}]]

set_input_delay  -clock clk -max $in_max  $clk_inputs
set_input_delay  -clock clk -min $in_min  $clk_inputs
set_output_delay -clock clk -max $out_max $clk_outputs
set_output_delay -clock clk -min $out_min $clk_outputs

set wr_inputs [get_ports {wsi_i wr_select_wir_i wr_capture_i wr_shift_i wr_update_i}]
set_input_delay  -clock wrck -max [expr {0.20 * $wrck_period}] $wr_inputs
set_input_delay  -clock wrck -min 50 $wr_inputs
set_output_delay -clock wrck -max [expr {0.20 * $wrck_period}] [get_ports wso_o]
set_output_delay -clock wrck -min 50 [get_ports wso_o]

# Resets are unbuffered before placement, so only data pins are timed here.
# The reset inputs are timed after clock tree synthesis in the layout flow.
set_false_path -from [get_ports {sys_rst_ni mgr_rst_ni wrst_ni}]

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_load 2.0 [all_outputs]
