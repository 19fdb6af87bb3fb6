# ============================================================================
# cist_lbist_top_eqv.sby : subsystem mutant equivalence
# ============================================================================

# The mutated unit and the top that instantiates it are written by
# scripts/mutants/eqv_lbist.sh into EQV_MUTANT

# pdr runs at the default size and pdr_small at the smallest shipped size.
# Signal correspondence first merges the registers that both copies share,
# which leaves pdr only the cone of the mutated line.

[tasks]
pdr prove full
pdr_small prove small
bmc small

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16

[engines]
prove: abc scorr -F 3; pdr
bmc: smtbmc yices

[script]
full: read_slang cist_pkg.sv cist_apb_if.sv cist_lbist_pkg.sv cist_lbist_taps_pkg.sv cist_lbist_cfg_if.sv cist_lbist_stat_if.sv cist_lbist_own_if.sv cist_lbist_clk_if.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv cist_fifo.sv cist_clock_gate_eqv.sv cist_lbist_regfile.sv cist_lbist_ctrl.sv cist_lbist_occ.sv cist_lbist_boundary.sv cist_lbist_decomp.sv cist_lbist_resp.sv cist_lbist_stream.sv cist_lbist_top.sv cist_lbist_unit_mutant.sv cist_lbist_top_mutant.sv cist_apb_requester_fv.sv cist_lbist_top_miter.sv --top cist_lbist_top_miter -G NUM_CHAINS=128 -G NUM_CHANNELS=8 -G NUM_DOMAINS=2 -G CHAIN_LEN_W=12 -G SNAP_DEPTH=8
small: read_slang cist_pkg.sv cist_apb_if.sv cist_lbist_pkg.sv cist_lbist_taps_pkg.sv cist_lbist_cfg_if.sv cist_lbist_stat_if.sv cist_lbist_own_if.sv cist_lbist_clk_if.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv cist_fifo.sv cist_clock_gate_eqv.sv cist_lbist_regfile.sv cist_lbist_ctrl.sv cist_lbist_occ.sv cist_lbist_boundary.sv cist_lbist_decomp.sv cist_lbist_resp.sv cist_lbist_stream.sv cist_lbist_top.sv cist_lbist_unit_mutant.sv cist_lbist_top_mutant.sv cist_apb_requester_fv.sv cist_lbist_top_miter.sv --top cist_lbist_top_miter
prep -top cist_lbist_top_miter
memory_map
flatten
techmap
opt -fast
setundef -undriven -anyseq
setundef -zero -init

[files]
rtl/pkg/cist_pkg.sv
rtl/if/cist_apb_if.sv
rtl/lbist/cist_lbist_pkg.sv
rtl/lbist/cist_lbist_taps_pkg.sv
rtl/lbist/if/cist_lbist_cfg_if.sv
rtl/lbist/if/cist_lbist_stat_if.sv
rtl/lbist/if/cist_lbist_own_if.sv
rtl/lbist/if/cist_lbist_clk_if.sv
rtl/lbist/if/cist_lbist_beat_if.sv
rtl/lbist/if/cist_lbist_resp_if.sv
rtl/common/cist_fifo.sv
dv/mutants/cist_clock_gate_eqv.sv
rtl/lbist/cist_lbist_regfile.sv
rtl/lbist/cist_lbist_ctrl.sv
rtl/lbist/cist_lbist_occ.sv
rtl/lbist/cist_lbist_boundary.sv
rtl/lbist/cist_lbist_decomp.sv
rtl/lbist/cist_lbist_resp.sv
rtl/lbist/cist_lbist_stream.sv
rtl/lbist/cist_lbist_top.sv
dv/mutants/cist_apb_requester_fv.sv
dv/mutants/cist_lbist_top_miter.sv
${EQV_MUTANT}/cist_lbist_unit_mutant.sv
${EQV_MUTANT}/cist_lbist_top_mutant.sv
