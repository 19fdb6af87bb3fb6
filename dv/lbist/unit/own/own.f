rtl/lbist/cist_lbist_pkg.sv
rtl/lbist/if/cist_lbist_cfg_if.sv
rtl/lbist/if/cist_lbist_stat_if.sv
rtl/lbist/if/cist_lbist_own_if.sv
rtl/lbist/if/cist_lbist_clk_if.sv
dv/macros/ICGx1_ASAP7_75t_R.sv
rtl/common/cist_clock_gate.sv
rtl/lbist/cist_lbist_occ.sv
rtl/lbist/cist_lbist_boundary.sv
dv/lbist/chk/cist_lbist_occ_chk.sv
dv/lbist/chk/cist_lbist_boundary_chk.sv
dv/lbist/unit/own/cist_lbist_own_tb_pkg.sv
dv/lbist/unit/own/cist_lbist_own_model.sv
dv/lbist/unit/own/cist_lbist_own_tb.sv
