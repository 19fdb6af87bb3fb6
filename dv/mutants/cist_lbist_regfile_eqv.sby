# ============================================================================
# cist_lbist_regfile_eqv.sby : register file mutant equivalence
# ============================================================================

# The mutant copy is written by scripts/mutants/eqv_lbist.sh into EQV_MUTANT

[tasks]
pdr
bmc

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
pdr: abc pdr
bmc: smtbmc yices

[script]
read_slang cist_pkg.sv cist_apb_if.sv cist_lbist_pkg.sv cist_lbist_cfg_if.sv cist_lbist_stat_if.sv cist_lbist_regfile.sv cist_lbist_regfile_mutant.sv cist_apb_requester_fv.sv cist_lbist_regfile_miter.sv --top cist_lbist_regfile_miter
prep -top cist_lbist_regfile_miter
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
rtl/lbist/if/cist_lbist_cfg_if.sv
rtl/lbist/if/cist_lbist_stat_if.sv
rtl/lbist/cist_lbist_regfile.sv
dv/mutants/cist_apb_requester_fv.sv
dv/mutants/cist_lbist_regfile_miter.sv
${EQV_MUTANT}/cist_lbist_regfile_mutant.sv
