// ============================================================================
// lint.vlt : Verilator lint waivers of the logic BIST subsystem
// ============================================================================

`verilator_config

// The package holds the whole format and register set of the manager, of
// which the subsystem uses only the APB link's address width default.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cist_pkg.sv"

// The abort command of the configuration link shares its name with a C
// library function. Verilator renames it in the generated model, so the
// warning has no effect on the design.
lint_off -rule SYMRSVDWORD -file "*rtl/lbist/if/cist_lbist_cfg_if.sv"
