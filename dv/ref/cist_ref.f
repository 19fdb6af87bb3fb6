dv/ref/cist_ref_pkg.sv
