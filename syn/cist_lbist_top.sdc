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

# The system's registers sit on the same balanced tree as ours. Their port
# delays go on a virtual clock that the router aligns with this tree.
create_clock -name clk_ports -period $clk_period

# Each partition clock is declared where the gate's output net leaves the
# block, so that the gate and any buffer the router adds before the port count
# as the clock's latency. The partition's registers are timed on that clock.
set part_clocks {}
set domain 0
while {[llength [get_ports -quiet "part_clk_o\[$domain\]"]] == 1} {
  create_generated_clock -name part_clk$domain -source [get_ports clk_i] -divide_by 1 \
    [get_ports "part_clk_o\[$domain\]"]
  lappend part_clocks part_clk$domain
  incr domain
}

if {[llength $part_clocks] == 0} {
  error "cist_lbist_top.sdc: no partition clock ports part_clk_o\[0\] and up"
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------

set clock_ports     [get_ports {clk_i part_clk_o*}]
set part_inputs     [get_ports scan_out_i*]
set part_outputs    [get_ports {scan_in_o* scan_en_o test_point_en_o part_rst_no part_iso_o}]
set system_inputs   [delete_from_list [all_inputs] [concat $clock_ports $part_inputs]]
set system_outputs  [delete_from_list [all_outputs] [concat $clock_ports $part_outputs]]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Every port keeps 20% of the period outside the block.
set port_max  [expr {0.20 * $clk_period}]
set port_min  50

# The resets are synchronous and reach the registers through their data
# pins, so they are timed like any other input. part_clk_en_i is the system's
# enable and meets the gate's enable check on clk.
set_input_delay  -clock clk_ports -max $port_max $system_inputs
set_input_delay  -clock clk_ports -min $port_min $system_inputs
set_output_delay -clock clk_ports -max $port_max $system_outputs
set_output_delay -clock clk_ports -min $port_min $system_outputs

# Any chain, test point, reset or clamp of the partition can sit in any
# domain, so each partition port is timed against every partition clock.
foreach clock $part_clocks {
  set_input_delay  -clock $clock -max $port_max $part_inputs  -add_delay
  set_input_delay  -clock $clock -min $port_min $part_inputs  -add_delay
  set_output_delay -clock $clock -max $port_max $part_outputs -add_delay
  set_output_delay -clock $clock -min $port_min $part_outputs -add_delay
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $system_inputs $part_inputs]
set_load 2.0 [all_outputs]
