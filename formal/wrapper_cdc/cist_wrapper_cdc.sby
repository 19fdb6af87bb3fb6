# ============================================================================
# cist_wrapper_cdc.sby : wrapper image tokens on two free clocks
# ============================================================================

[tasks]
prove
pointer
cover
bmc

[options]
prove: mode prove
prove: depth 3
pointer: mode prove
cover: mode cover
cover: depth 60
bmc: mode bmc
bmc: depth 100
multiclock on

[engines]
prove: smtbmc yices
pointer: abc pdr
cover: smtbmc yices
bmc: abc bmc3

[script]
read_slang cist_pkg.sv cist_apb_if.sv cist_wimg_if.sv cist_sync.sv cist_async_fifo.sv cist_wrapper_cdc.sv cist_wrapper_cdc_ports.sv --top cist_wrapper_cdc_ports
~pointer: read_verilog -sv -formal cist_wrapper_reset_env.sv cist_wrapper_cdc_fv.sv
pointer: read_verilog -sv -formal -DPOINTER_ONLY cist_wrapper_reset_env.sv cist_wrapper_cdc_fv.sv
prep -top cist_wrapper_cdc_fv
memory_map
setundef -zero -init

[files]
rtl/pkg/cist_pkg.sv
rtl/if/cist_apb_if.sv
rtl/if/cist_wimg_if.sv
rtl/common/cist_sync.sv
rtl/common/cist_async_fifo.sv
rtl/wrapper/cist_wrapper_cdc.sv
formal/wrapper_cdc/cist_wrapper_cdc_ports.sv
formal/wrapper_cdc/cist_wrapper_reset_env.sv
formal/wrapper_cdc/cist_wrapper_cdc_fv.sv
