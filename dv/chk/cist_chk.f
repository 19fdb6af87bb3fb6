dv/chk/cist_async_fifo_fv_sva.sv
dv/chk/cist_cluster_tester_chk.sv
dv/chk/cist_common_chk.sv
dv/chk/cist_core_iso_chk.sv
dv/chk/cist_core_iso_fv_sva.sv
dv/chk/cist_core_steer_chk.sv
dv/chk/cist_fault_mgr_chk.sv
dv/chk/cist_fault_mgr_fv_sva.sv
dv/chk/cist_fifo_fv_sva.sv
dv/chk/cist_lib_fetch_chk.sv
dv/chk/cist_misr_chk.sv
dv/chk/cist_regfile_chk.sv
dv/chk/cist_ring_head_chk.sv
dv/chk/cist_ring_head_fv_sva.sv
dv/chk/cist_sequencer_chk.sv
dv/chk/cist_wrapper_chk.sv
