rtl/pkg/cist_pkg.sv
rtl/if/cist_apb_if.sv
rtl/if/cist_wimg_if.sv
rtl/common/cist_sync.sv
rtl/common/cist_async_fifo.sv
rtl/wrapper/cist_wrapper_tap.sv
rtl/wrapper/cist_wrapper_cdc.sv
rtl/wrapper/cist_wrapper.sv
dv/chk/cist_wrapper_chk.sv
dv/unit/wrapper/cist_wrapper_tb_pkg.sv
dv/unit/wrapper/cist_wrapper_tb_port.sv
dv/unit/wrapper/cist_wrapper_tb_apb.sv
dv/unit/wrapper/cist_wrapper_tb_img.sv
dv/unit/wrapper/cist_wrapper_tb.sv
