rtl/pkg/cist_pkg.sv
rtl/if/cist_apb_if.sv
rtl/lbist/cist_lbist_pkg.sv
rtl/lbist/cist_lbist_taps_pkg.sv
rtl/lbist/if/cist_lbist_cfg_if.sv
rtl/lbist/if/cist_lbist_stat_if.sv
rtl/lbist/if/cist_lbist_own_if.sv
rtl/lbist/if/cist_lbist_clk_if.sv
rtl/lbist/if/cist_lbist_beat_if.sv
rtl/lbist/if/cist_lbist_resp_if.sv
rtl/common/cist_fifo.sv
rtl/common/cist_clock_gate.sv
rtl/lbist/cist_lbist_regfile.sv
rtl/lbist/cist_lbist_ctrl.sv
rtl/lbist/cist_lbist_occ.sv
rtl/lbist/cist_lbist_boundary.sv
rtl/lbist/cist_lbist_decomp.sv
rtl/lbist/cist_lbist_resp.sv
rtl/lbist/cist_lbist_stream.sv
rtl/lbist/cist_lbist_top.sv
