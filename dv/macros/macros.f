dv/macros/cist_sram_1rw_model.sv
dv/macros/cist_sram_1r1w_model.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/ICGx1_ASAP7_75t_R.sv
