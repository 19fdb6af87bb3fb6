dv/lbist/tb/cist_lbist_stream_port_chk.sv
