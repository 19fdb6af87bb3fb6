rtl/pkg/cist_pkg.sv
rtl/if/cist_apb_if.sv
rtl/if/cist_axi_if.sv
rtl/if/cist_ring_if.sv
rtl/if/cist_img_if.sv
rtl/if/cist_wimg_if.sv
rtl/if/cist_fetch_if.sv
rtl/if/cist_desc_if.sv
rtl/if/cist_ctl_if.sv
rtl/if/cist_log_if.sv
rtl/if/cist_ringctl_if.sv
rtl/if/cist_verdict_if.sv
rtl/if/cist_fm_if.sv
rtl/if/cist_clstat_if.sv
rtl/if/cist_run_if.sv
rtl/if/cist_bufrd_if.sv
rtl/if/cist_retire_if.sv
-f rtl/common/cist_common.f
rtl/wrapper/cist_wrapper_tap.sv
rtl/wrapper/cist_wrapper_cdc.sv
rtl/wrapper/cist_wrapper.sv
rtl/global/cist_regfile.sv
rtl/global/cist_sequencer.sv
rtl/global/cist_fault_mgr_map.sv
rtl/global/cist_fault_mgr.sv
rtl/global/cist_lib_ar.sv
rtl/global/cist_lib_wimg.sv
rtl/global/cist_lib_fetch.sv
rtl/global/cist_ring_head.sv
rtl/cluster/cist_cluster_pkg.sv
rtl/cluster/cist_buf_bank.sv
rtl/cluster/cist_verdict.sv
rtl/cluster/cist_cluster_sched.sv
rtl/cluster/cist_ring_stop.sv
rtl/cluster/cist_cluster_tester.sv
rtl/core/cist_core_burst.sv
rtl/core/cist_line_buf.sv
rtl/core/cist_core_steer_rd.sv
rtl/core/cist_core_steer_wr.sv
rtl/core/cist_core_scratch.sv
rtl/core/cist_core_steer.sv
rtl/core/cist_misr.sv
rtl/core/cist_core_iso.sv
rtl/core/cist_core_slice.sv
rtl/top/cist_top.sv
