# ============================================================================
# cist_lbist_own.sby : partition ownership, handshake and release
# ============================================================================

[tasks]
c1d1 prove
c4d1 prove
c4d2 prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices

# The clock gate wrapper is read as a black box. Its cell model is read only
# so that the wrapper elaborates.
[script]
c1d1: read_slang cist_lbist_pkg.sv cist_lbist_taps_pkg.sv cist_lbist_cfg_if.sv cist_lbist_stat_if.sv cist_lbist_own_if.sv cist_lbist_clk_if.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv ICGx1_ASAP7_75t_R.sv cist_clock_gate.sv cist_lbist_occ.sv cist_lbist_boundary.sv cist_lbist_decomp.sv cist_lbist_own_fv.sv --top cist_lbist_own_fv --blackboxed-module cist_clock_gate -G NUM_CHANNELS=1 -G NUM_DOMAINS=1
c4d1: read_slang cist_lbist_pkg.sv cist_lbist_taps_pkg.sv cist_lbist_cfg_if.sv cist_lbist_stat_if.sv cist_lbist_own_if.sv cist_lbist_clk_if.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv ICGx1_ASAP7_75t_R.sv cist_clock_gate.sv cist_lbist_occ.sv cist_lbist_boundary.sv cist_lbist_decomp.sv cist_lbist_own_fv.sv --top cist_lbist_own_fv --blackboxed-module cist_clock_gate -G NUM_CHANNELS=4 -G NUM_DOMAINS=1
c4d2: read_slang cist_lbist_pkg.sv cist_lbist_taps_pkg.sv cist_lbist_cfg_if.sv cist_lbist_stat_if.sv cist_lbist_own_if.sv cist_lbist_clk_if.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv ICGx1_ASAP7_75t_R.sv cist_clock_gate.sv cist_lbist_occ.sv cist_lbist_boundary.sv cist_lbist_decomp.sv cist_lbist_own_fv.sv --top cist_lbist_own_fv --blackboxed-module cist_clock_gate -G NUM_CHANNELS=4 -G NUM_DOMAINS=2
cover: read_slang cist_lbist_pkg.sv cist_lbist_taps_pkg.sv cist_lbist_cfg_if.sv cist_lbist_stat_if.sv cist_lbist_own_if.sv cist_lbist_clk_if.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv ICGx1_ASAP7_75t_R.sv cist_clock_gate.sv cist_lbist_occ.sv cist_lbist_boundary.sv cist_lbist_decomp.sv cist_lbist_own_fv.sv --top cist_lbist_own_fv --blackboxed-module cist_clock_gate -G NUM_CHANNELS=4 -G NUM_DOMAINS=2
bmc: read_slang cist_lbist_pkg.sv cist_lbist_taps_pkg.sv cist_lbist_cfg_if.sv cist_lbist_stat_if.sv cist_lbist_own_if.sv cist_lbist_clk_if.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv ICGx1_ASAP7_75t_R.sv cist_clock_gate.sv cist_lbist_occ.sv cist_lbist_boundary.sv cist_lbist_decomp.sv cist_lbist_own_fv.sv --top cist_lbist_own_fv --blackboxed-module cist_clock_gate -G NUM_CHANNELS=4 -G NUM_DOMAINS=2
prep -top cist_lbist_own_fv

[files]
rtl/lbist/cist_lbist_pkg.sv
rtl/lbist/cist_lbist_taps_pkg.sv
rtl/lbist/if/cist_lbist_cfg_if.sv
rtl/lbist/if/cist_lbist_stat_if.sv
rtl/lbist/if/cist_lbist_own_if.sv
rtl/lbist/if/cist_lbist_clk_if.sv
rtl/lbist/if/cist_lbist_beat_if.sv
rtl/lbist/if/cist_lbist_resp_if.sv
dv/macros/ICGx1_ASAP7_75t_R.sv
rtl/common/cist_clock_gate.sv
rtl/lbist/cist_lbist_occ.sv
rtl/lbist/cist_lbist_boundary.sv
rtl/lbist/cist_lbist_decomp.sv
formal/lbist/cist_lbist_own_fv.sv
