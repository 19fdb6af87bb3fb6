rtl/pkg/cist_pkg.sv
rtl/if/cist_axi_if.sv
rtl/if/cist_bufrd_if.sv
rtl/if/cist_retire_if.sv
rtl/if/cist_run_if.sv
rtl/common/cist_rr_arb.sv
rtl/common/cist_ram_1rw.sv
dv/macros/cist_sram_1rw_model.sv
dv/macros/fakeram7_128x64.sv
rtl/core/cist_core_burst.sv
rtl/core/cist_line_buf.sv
rtl/core/cist_core_steer_rd.sv
rtl/core/cist_core_steer_wr.sv
rtl/core/cist_core_scratch.sv
rtl/core/cist_core_steer.sv
rtl/core/cist_misr.sv
rtl/core/cist_core_iso.sv
rtl/core/cist_core_slice.sv
dv/chk/cist_core_iso_chk.sv
dv/chk/cist_core_steer_chk.sv
dv/chk/cist_misr_chk.sv
dv/unit/core_slice/cist_core_slice_tb_pkg.sv
dv/unit/core_slice/cist_core_slice_tb_net.sv
dv/unit/core_slice/cist_core_slice_tb_core.sv
dv/unit/core_slice/cist_core_slice_tb_bufrd.sv
dv/unit/core_slice/cist_core_slice_tb.sv
