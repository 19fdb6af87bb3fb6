rtl/pkg/cist_pkg.sv
rtl/if/cist_apb_if.sv
rtl/lbist/cist_lbist_pkg.sv
rtl/lbist/if/cist_lbist_cfg_if.sv
rtl/lbist/if/cist_lbist_stat_if.sv
rtl/lbist/cist_lbist_regfile.sv
dv/lbist/chk/cist_lbist_regfile_chk.sv
dv/lbist/unit/regfile/cist_lbist_regfile_tb.sv
