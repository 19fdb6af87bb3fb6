# ============================================================================
# cist_unit.sdc : timing constraints of one unit laid out alone
# ============================================================================
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.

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

# Only the test-access wrapper has the wrapper clock
set wrck_inputs  {}
set wrck_outputs {}

if {$unit eq "cist_wrapper"} {
  create_clock -name wrck -period $wrck_period [get_ports wrck_i]
  create_clock -name wrck_ports -period $wrck_period

  set wrck_inputs  [get_ports {wrst_ni wsi_i select_wir_i capture_wr_i shift_wr_i update_wr_i}]
  set wrck_outputs [get_ports wso_o]
}

# ----------------------------------------------------------------------------
# Clock crossing
# ----------------------------------------------------------------------------

# The wrapper clock is unrelated to clk, but some crossing paths must still be
# short. The clk side reads the FIFO slots with no flop between, a Gray
# pointer steps one bit at a time only while its bits arrive close together,
# and the held request fields and the access result are sampled a set number
# of edges after the handshake. Every path between the domains, ports
# included, is bounded to one clk period, clock latency left out, and has no
# hold check, because the synchronizers and the handshake allow for a sample
# taken during a change. The spread over the bits of each pointer is checked
# at sign-off.
if {$unit eq "cist_wrapper"} {
  set crossing_max $clk_period
  set clk_domain   [get_clocks {clk clk_ports}]
  set wrck_domain  [get_clocks {wrck wrck_ports}]

  foreach {from to} [list $clk_domain $wrck_domain $wrck_domain $clk_domain] {
    set_max_delay -ignore_clock_latency -from $from -to $to $crossing_max
    set_false_path -hold -from $from -to $to
  }
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------

set clock_ports  [get_ports [expr {$unit eq "cist_wrapper" ? {clk_i wrck_i} : {clk_i}}]]
set clk_inputs   [delete_from_list [all_inputs] [concat $clock_ports $wrck_inputs]]
set clk_outputs  [delete_from_list [all_outputs] $wrck_outputs]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Ports at the boundary of the manager keep the top level's budget of 20% of
# the period outside the unit on either side.
set boundary_percent 20
set in_min           50
set out_min          50

set boundary_ports {sys_rst_ni rst_ni irq_o apb.* axi.*
                    core_i.* core_d.* net_i.* net_d.* retire.*
                    core_rst_no core_test_boot_o core_boot_addr_o
                    claim_req_o claim_gnt_i job_req_i}

# A link between two units is budgeted by the percentage of the period that
# has passed when its signal arrives. The receiver takes it as its input
# delay and the driver the rest as its output delay, so the two units on a
# link share exactly one period. Links are split in half unless listed below.
set link_percent 50

# A link driven straight from registers or from a bank RAM gives the driver
# less than half. Where a handshake passes combinationally through a unit,
# the arrival moves later at each unit on the chain, so that every unit on it
# keeps part of the same period.
set link_arrivals {
  {*buf*.req *buf*.buf_sel *buf*.row run*.bound_buf}                  20
  {*buf*.rvalid *buf*.rdata}                                          30
  {*buf*.gnt run*.hdr}                                                80
  {run*.want run*.quarantined}                                        20
  {run*.bind_now}                                                     65
  {ring_in.flit ring_out.flit}                                        30
  {ctl.cmd_back ring.cmd_back}                                        70
  {ctl.cmd_valid ctl.img_valid ring.cmd_valid ring.img_valid}         40
  {ctl.cmd_ready ctl.img_ready ctl.img_end_sent ctl.img_end_good
   ring.cmd_ready ring.img_ready ring.img_end_sent ring.img_end_good} 60
  {fetch.done_valid fm.retry_pop}                                     80
  {ctl.img_src desc.req fm.need_req verdict.valid verdict.verdict
   log.pass_req log.pass_prev}                                        30
  {fetch.from_wrapper desc.gnt fm.need_gnt fm.idle log.pass_gnt}      70
  {ctl.epoch_is_open ctl.epoch_tag ctl.epoch_count ctl.cur_snippet
   ctl.cur_valid ctl.busy ctl.cmd_busy log.head* log.count
   log.overflow stat.quarantined clstat*.quarantined quarantined_i}   40
  {wrap_apb.pready wrap_apb.prdata wrap_apb.pslverr
   reg_apb.pready reg_apb.prdata reg_apb.pslverr}                     80
}

# The wrapper names its image link img. The library fetch calls the same
# link wimg and its own link to the ring head img.
if {$unit eq "cist_wrapper"} {
  lappend link_arrivals {img.valid img.sof img.cut img.data}   20 \
                        {img.ready}                            80
} else {
  lappend link_arrivals {wimg.valid wimg.sof wimg.cut wimg.data} 20 \
                        {wimg.ready}                             80 \
                        {img.valid img.last img.good img.data}   40 \
                        {img.ready}                              60
}

# Arrival of every clk port by name, the first match winning
set arrival [dict create]

foreach port [get_ports -quiet $boundary_ports] {
  dict set arrival [get_full_name $port] boundary
}

foreach {patterns percent} $link_arrivals {
  foreach port [get_ports -quiet $patterns] {
    set name [get_full_name $port]
    if {![dict exists $arrival $name]} {
      dict set arrival $name $percent
    }
  }
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The resets are synchronous and reach the registers through their data
# pins, so they are timed like any other input.
foreach port $clk_inputs {
  set name [get_full_name $port]
  set percent [expr {[dict exists $arrival $name] ? [dict get $arrival $name] : $link_percent}]
  if {$percent eq "boundary"} {
    set percent $boundary_percent
  }
  set_input_delay -clock clk_ports -max [expr {$percent * $clk_period / 100}] $port
  set_input_delay -clock clk_ports -min $in_min $port
}

foreach port $clk_outputs {
  set name [get_full_name $port]
  set percent [expr {[dict exists $arrival $name] ? [dict get $arrival $name] : $link_percent}]
  if {$percent eq "boundary"} {
    set percent [expr {100 - $boundary_percent}]
  }
  set_output_delay -clock clk_ports -max [expr {(100 - $percent) * $clk_period / 100}] $port
  set_output_delay -clock clk_ports -min $out_min $port
}

if {$unit eq "cist_wrapper"} {
  set wrck_max [expr {$boundary_percent * $wrck_period / 100}]

  set_input_delay  -clock wrck_ports -max $wrck_max $wrck_inputs
  set_input_delay  -clock wrck_ports -min $in_min   $wrck_inputs

  # The tester samples wso_o on the falling edge of wrck
  set_output_delay -clock wrck_ports -clock_fall -max $wrck_max $wrck_outputs
  set_output_delay -clock wrck_ports -clock_fall -min $out_min  $wrck_outputs
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $clk_inputs $wrck_inputs]
set_load 2.0 [all_outputs]
