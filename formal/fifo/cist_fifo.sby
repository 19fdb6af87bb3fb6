# ============================================================================
# cist_fifo.sby : flop FIFO proofs
# ============================================================================

[tasks]
depth1 prove
depth3 prove
depth8 prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
depth1: read_slang cist_fifo.sv cist_fifo_fv.sv --top cist_fifo_fv -G DEPTH=1
depth3: read_slang cist_fifo.sv cist_fifo_fv.sv --top cist_fifo_fv -G DEPTH=3
depth8: read_slang cist_fifo.sv cist_fifo_fv.sv --top cist_fifo_fv -G DEPTH=8
cover: read_slang cist_fifo.sv cist_fifo_fv.sv --top cist_fifo_fv -G DEPTH=3
prep -top cist_fifo_fv

[files]
rtl/common/cist_fifo.sv
formal/fifo/cist_fifo_fv.sv
