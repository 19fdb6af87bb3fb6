// ============================================================================
// lint.vlt : Verilator lint waivers with their reasons
// ============================================================================

`verilator_config

// The package holds the whole format and register set, and every build uses
// only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cist_pkg.sv"

// Interface members named after their link (verdict, log) hide the port of the
// same name in the top, which connects interfaces by name.
lint_off -rule VARHIDDEN -file "*rtl/top/cist_top.sv"

// The AXI link carries all five channels. The instruction ports and the
// library port use only the read channels, and the library read uses one ID.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cist_axi_if.sv"

// The fetch takes the whole descriptor word, of which it needs address,
// length and CRC.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cist_fetch_if.sv"
