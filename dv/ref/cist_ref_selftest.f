-f dv/ref/cist_ref.f
dv/ref/cist_ref_selftest.sv
