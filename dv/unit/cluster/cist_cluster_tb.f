rtl/pkg/cist_pkg.sv
rtl/cluster/cist_cluster_pkg.sv
rtl/if/cist_ring_if.sv
rtl/if/cist_run_if.sv
rtl/if/cist_bufrd_if.sv
rtl/if/cist_clstat_if.sv
rtl/common/cist_rr_arb.sv
rtl/common/cist_ram_1rw.sv
dv/macros/cist_sram_1rw_model.sv
dv/macros/fakeram7_64x256.sv
rtl/cluster/cist_ring_stop.sv
rtl/cluster/cist_buf_bank.sv
rtl/cluster/cist_verdict.sv
rtl/cluster/cist_cluster_sched.sv
rtl/cluster/cist_cluster_tester.sv
dv/chk/cist_cluster_tester_chk.sv
dv/unit/cluster/cist_cluster_tb_pkg.sv
+incdir+dv/unit/cluster
dv/unit/cluster/cist_cluster_tb.sv
