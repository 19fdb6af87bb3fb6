+incdir+dv/lbist/tb
+incdir+dv/lbist/ref
dv/lbist/ref/cist_lbist_ref_pkg.sv
dv/lbist/tb/cist_lbist_tb_if.sv
dv/lbist/tb/cist_lbist_tb_stream_if.sv
dv/lbist/tb/cist_lbist_tb_pkg.sv
dv/lbist/tb/cist_lbist_tb_partition.sv
dv/lbist/tb/cist_lbist_tb_system.sv
dv/lbist/tb/cist_lbist_tb_pulses.sv
dv/lbist/tb/cist_lbist_top_chk.sv
dv/lbist/tb/cist_lbist_tb_top.sv
-f dv/lbist/tb/cist_lbist_tb_stream.f
