# ============================================================================
# pnr_synth.tcl : gatesyn settings for the layout's synthesis
# ============================================================================

# Registers hold the value of the source, never its complement, so that the
# equivalence check can pair them with the RTL.
set_design_rules -same_polarity

if {[info exists ::env(PNR_RESET_PORTS)] && $::env(PNR_RESET_PORTS) ne ""} {
  set_reset_inputs $::env(PNR_RESET_PORTS)
}
