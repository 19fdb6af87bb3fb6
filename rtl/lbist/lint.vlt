// ============================================================================
// lint.vlt : Verilator lint waivers of the logic BIST subsystem
// ============================================================================

`verilator_config

// The package holds the whole format and register set of the manager, of
// which the subsystem uses only the APB link's address width default.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cist_pkg.sv"
