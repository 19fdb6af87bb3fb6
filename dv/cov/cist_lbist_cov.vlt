// ============================================================================
// cist_lbist_cov.vlt : logic BIST coverage scope
// ============================================================================

`verilator_config

// Only the RTL is measured. Cover properties of the port checkers and of the
// cover modules still count with their files switched off.
coverage_off -file "dv/lbist/*"
coverage_off -file "dv/macros/*"
coverage_off -file "dv/cov/*"
