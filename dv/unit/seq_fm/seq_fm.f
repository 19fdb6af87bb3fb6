rtl/pkg/cist_pkg.sv
rtl/if/cist_ctl_if.sv
rtl/if/cist_desc_if.sv
rtl/if/cist_fetch_if.sv
rtl/if/cist_ringctl_if.sv
rtl/if/cist_fm_if.sv
rtl/if/cist_clstat_if.sv
rtl/if/cist_verdict_if.sv
rtl/if/cist_log_if.sv
rtl/if/cist_axi_if.sv
rtl/if/cist_img_if.sv
rtl/if/cist_wimg_if.sv
rtl/common/cist_fifo.sv
rtl/common/cist_ram_1rw.sv
rtl/common/cist_rr_arb.sv
rtl/common/cist_crc32c.sv
rtl/common/cist_ram_1r1w.sv
dv/macros/cist_sram_1rw_model.sv
dv/macros/fakeram_256x64.sv
dv/macros/cist_sram_1r1w_model.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/global/cist_fault_mgr_map.sv
rtl/global/cist_fault_mgr.sv
rtl/global/cist_sequencer.sv
rtl/global/cist_lib_ar.sv
rtl/global/cist_lib_wimg.sv
rtl/global/cist_lib_fetch.sv
dv/chk/cist_common_chk.sv
dv/chk/cist_fault_mgr_chk.sv
dv/chk/cist_sequencer_chk.sv
dv/chk/cist_lib_fetch_chk.sv
dv/ref/cist_ref_pkg.sv
+incdir+dv/unit/seq_fm
dv/unit/seq_fm/seq_fm_tb_pkg.sv
dv/unit/lib_fetch/cist_lib_fetch_tb_pkg.sv
dv/unit/seq_fm/seq_fm_regs.sv
dv/unit/seq_fm/seq_fm_fetch.sv
dv/unit/seq_fm/seq_fm_ring.sv
dv/unit/seq_fm/tb_seq_fm.sv
dv/unit/seq_fm/tb_seq_close.sv
