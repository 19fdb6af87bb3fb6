# ============================================================================
# cist_lbist_stream.sby : stream port proofs
# ============================================================================

[tasks]
order prove
reserve prove
flush prove
quiet prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
order: read_slang cist_lbist_pkg.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv cist_lbist_stat_if.sv cist_fifo.sv cist_lbist_stream.sv cist_lbist_stream_fv.sv --top cist_lbist_stream_fv -G RESERVE=0 -G FLUSH=0 -G QUIET=0
reserve: read_slang cist_lbist_pkg.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv cist_lbist_stat_if.sv cist_fifo.sv cist_lbist_stream.sv cist_lbist_stream_fv.sv --top cist_lbist_stream_fv -G ORDER=0 -G FLUSH=0 -G QUIET=0
flush: read_slang cist_lbist_pkg.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv cist_lbist_stat_if.sv cist_fifo.sv cist_lbist_stream.sv cist_lbist_stream_fv.sv --top cist_lbist_stream_fv -G ORDER=0 -G RESERVE=0 -G QUIET=0
quiet: read_slang cist_lbist_pkg.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv cist_lbist_stat_if.sv cist_fifo.sv cist_lbist_stream.sv cist_lbist_stream_fv.sv --top cist_lbist_stream_fv -G ORDER=0 -G RESERVE=0 -G FLUSH=0
cover: read_slang cist_lbist_pkg.sv cist_lbist_beat_if.sv cist_lbist_resp_if.sv cist_lbist_stat_if.sv cist_fifo.sv cist_lbist_stream.sv cist_lbist_stream_fv.sv --top cist_lbist_stream_fv
prep -top cist_lbist_stream_fv

[files]
rtl/lbist/cist_lbist_pkg.sv
rtl/lbist/if/cist_lbist_beat_if.sv
rtl/lbist/if/cist_lbist_resp_if.sv
rtl/lbist/if/cist_lbist_stat_if.sv
rtl/common/cist_fifo.sv
rtl/lbist/cist_lbist_stream.sv
formal/lbist_stream/cist_lbist_stream_fv.sv
