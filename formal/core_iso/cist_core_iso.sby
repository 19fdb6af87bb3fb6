# ============================================================================
# cist_core_iso.sby : claim and isolation proofs
# ============================================================================

[tasks]
pulse3 prove
pulse32 prove
pulse1 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
pulse3: read_slang cist_pkg.sv cist_axi_if.sv cist_core_iso.sv cist_core_iso_fv.sv --top cist_core_iso_fv -G RST_PULSE=3
pulse32: read_slang cist_pkg.sv cist_axi_if.sv cist_core_iso.sv cist_core_iso_fv.sv --top cist_core_iso_fv -G RST_PULSE=32
pulse1: read_slang cist_pkg.sv cist_axi_if.sv cist_core_iso.sv cist_core_iso_fv.sv --top cist_core_iso_fv -G RST_PULSE=1
cover: read_slang cist_pkg.sv cist_axi_if.sv cist_core_iso.sv cist_core_iso_fv.sv --top cist_core_iso_fv -G RST_PULSE=3
prep -top cist_core_iso_fv

[files]
rtl/pkg/cist_pkg.sv
rtl/if/cist_axi_if.sv
rtl/core/cist_core_iso.sv
formal/core_iso/cist_core_iso_fv.sv
