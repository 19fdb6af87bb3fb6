dv/ref/cist_ref_pkg.sv
dv/tb/cist_tb_pkg.sv
dv/tb/cist_tb_axi_if.sv
dv/tb/cist_tb_apb.sv
dv/tb/cist_tb_dram.sv
dv/tb/cist_tb_net.sv
dv/tb/cist_tb_core.sv
dv/tb/cist_tb_dispatcher.sv
dv/tb/cist_tb_top.sv
