dv/lbist/chk/cist_lbist_stream_chk.sv
dv/lbist/chk/cist_lbist_resp_chk.sv
dv/lbist/chk/cist_lbist_decomp_chk.sv
dv/lbist/chk/cist_lbist_occ_chk.sv
dv/lbist/chk/cist_lbist_boundary_chk.sv
dv/lbist/chk/cist_lbist_regfile_chk.sv
dv/lbist/chk/cist_lbist_ctrl_chk.sv
