# ============================================================================
# cist_wrapper_eqv.sby : wrapper mutant equivalence on free clocks
# ============================================================================

# The mutant copies are written by scripts/mutants/eqv.sh into EQV_MUTANT

[tasks]
induction invariant
cover invariant
down downinv
pdr
bmc

[options]
induction: mode prove
induction: depth 4
down: mode prove
down: depth 4
cover: mode cover
cover: depth 48
pdr: mode prove
bmc: mode bmc
bmc: depth 60
multiclock on

[engines]
induction: smtbmc yices
down: smtbmc yices
cover: smtbmc yices
pdr: abc scorr; pdr
bmc: smtbmc yices

[script]
read_slang cist_pkg.sv cist_apb_if.sv cist_wimg_if.sv cist_sync.sv cist_async_fifo.sv cist_wrapper_tap.sv cist_wrapper_cdc.sv cist_wrapper.sv cist_wrapper_eqv.sv cist_sync_mutant.sv cist_async_fifo_mutant.sv cist_wrapper_tap_mutant.sv cist_wrapper_cdc_mutant.sv cist_wrapper_mutant.sv cist_wrapper_eqv_mutant.sv --top cist_wrapper_eqv --top cist_wrapper_eqv_mutant
invariant: read_verilog -sv -formal -D DRAINED_INVARIANT cist_wrapper_reset_env.sv cist_wrapper_miter.sv
downinv: read_verilog -sv -formal -D DOWN_INVARIANT cist_wrapper_reset_env.sv cist_wrapper_miter.sv
pdr: read_verilog -sv -formal cist_wrapper_reset_env.sv cist_wrapper_miter.sv
bmc: read_verilog -sv -formal cist_wrapper_reset_env.sv cist_wrapper_miter.sv
prep -top cist_wrapper_miter
memory_map
setundef -zero -init

[files]
rtl/pkg/cist_pkg.sv
rtl/if/cist_apb_if.sv
rtl/if/cist_wimg_if.sv
rtl/common/cist_sync.sv
rtl/common/cist_async_fifo.sv
rtl/wrapper/cist_wrapper_tap.sv
rtl/wrapper/cist_wrapper_cdc.sv
rtl/wrapper/cist_wrapper.sv
dv/mutants/cist_wrapper_eqv.sv
formal/wrapper_cdc/cist_wrapper_reset_env.sv
dv/mutants/cist_wrapper_miter.sv
${EQV_MUTANT}/cist_sync_mutant.sv
${EQV_MUTANT}/cist_async_fifo_mutant.sv
${EQV_MUTANT}/cist_wrapper_tap_mutant.sv
${EQV_MUTANT}/cist_wrapper_cdc_mutant.sv
${EQV_MUTANT}/cist_wrapper_mutant.sv
${EQV_MUTANT}/cist_wrapper_eqv_mutant.sv
