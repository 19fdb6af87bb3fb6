-f rtl/cist_lbist_top.f
dv/macros/ICGx1_ASAP7_75t_R.sv
