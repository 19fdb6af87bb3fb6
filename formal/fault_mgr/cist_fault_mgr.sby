# ============================================================================
# cist_fault_mgr.sby : pass map recording proofs
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode bmc
reach: depth 560

[engines]
prove: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang cist_pkg.sv cist_verdict_if.sv cist_fm_if.sv cist_log_if.sv cist_fifo.sv cist_ram_1rw.sv fakeram_256x64.sv cist_fault_mgr_map.sv cist_fault_mgr.sv cist_fault_mgr_fv.sv --top cist_fault_mgr_fv
reach: read_slang cist_pkg.sv cist_verdict_if.sv cist_fm_if.sv cist_log_if.sv cist_fifo.sv cist_ram_1rw.sv fakeram_256x64.sv cist_fault_mgr_map.sv cist_fault_mgr.sv cist_fault_mgr_fv.sv --top cist_fault_mgr_fv -G REACH=1
prep -top cist_fault_mgr_fv

[files]
rtl/pkg/cist_pkg.sv
rtl/if/cist_verdict_if.sv
rtl/if/cist_fm_if.sv
rtl/if/cist_log_if.sv
rtl/common/cist_fifo.sv
rtl/common/cist_ram_1rw.sv
formal/fault_mgr/fakeram_256x64.sv
rtl/global/cist_fault_mgr_map.sv
rtl/global/cist_fault_mgr.sv
formal/fault_mgr/cist_fault_mgr_fv.sv
