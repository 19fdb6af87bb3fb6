# ============================================================================
# cist_async_fifo.sby : dual-clock FIFO proofs
# ============================================================================

[tasks]
depth2 prove
depth4 prove
depth8 prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40
multiclock on

[engines]
smtbmc yices

[script]
depth2: read_slang cist_sync.sv cist_async_fifo.sv cist_async_fifo_fv.sv --top cist_async_fifo_fv -G DEPTH=2
depth4: read_slang cist_sync.sv cist_async_fifo.sv cist_async_fifo_fv.sv --top cist_async_fifo_fv -G DEPTH=4
depth8: read_slang cist_sync.sv cist_async_fifo.sv cist_async_fifo_fv.sv --top cist_async_fifo_fv -G DEPTH=8
cover: read_slang cist_sync.sv cist_async_fifo.sv cist_async_fifo_fv.sv --top cist_async_fifo_fv -G DEPTH=4
prep -top cist_async_fifo_fv

[files]
rtl/common/cist_sync.sv
rtl/common/cist_async_fifo.sv
formal/async_fifo/cist_async_fifo_fv.sv
