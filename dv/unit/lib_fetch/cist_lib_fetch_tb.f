rtl/pkg/cist_pkg.sv
rtl/if/cist_fetch_if.sv
rtl/if/cist_axi_if.sv
rtl/if/cist_img_if.sv
rtl/if/cist_wimg_if.sv
rtl/if/cist_ringctl_if.sv
rtl/if/cist_ring_if.sv
rtl/if/cist_verdict_if.sv
rtl/common/cist_crc32c.sv
rtl/common/cist_fifo.sv
rtl/common/cist_ram_1r1w.sv
dv/macros/cist_sram_1r1w_model.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/global/cist_lib_ar.sv
rtl/global/cist_lib_wimg.sv
rtl/global/cist_lib_fetch.sv
rtl/global/cist_ring_head.sv
dv/chk/cist_lib_fetch_chk.sv
dv/chk/cist_ring_head_chk.sv
dv/unit/lib_fetch/cist_lib_fetch_tb_pkg.sv
dv/unit/lib_fetch/cist_lib_fetch_tb_dram.sv
dv/unit/lib_fetch/cist_lib_fetch_tb.sv
dv/unit/lib_fetch/cist_ring_head_tb.sv
