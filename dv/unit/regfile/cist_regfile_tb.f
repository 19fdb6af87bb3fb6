rtl/pkg/cist_pkg.sv
rtl/if/cist_apb_if.sv
rtl/if/cist_desc_if.sv
rtl/if/cist_ctl_if.sv
rtl/if/cist_log_if.sv
-f rtl/common/cist_common.f
-f dv/macros/macros.f
rtl/global/cist_regfile.sv
dv/chk/cist_common_chk.sv
dv/chk/cist_regfile_chk.sv
dv/unit/regfile/cist_regfile_tb.sv
