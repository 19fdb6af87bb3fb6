rtl/common/cist_sync.sv
rtl/common/cist_fifo.sv
rtl/common/cist_async_fifo.sv
rtl/common/cist_rr_arb.sv
rtl/common/cist_crc32c.sv
rtl/common/cist_ram_1rw.sv
rtl/common/cist_ram_1r1w.sv
