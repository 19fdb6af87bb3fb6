# ============================================================================
# cist_ring_head.sby : ring head slot and intake proofs
# ============================================================================

[tasks]
safety prove_induction
progress prove_pdr
cover

[options]
prove_induction: mode prove
prove_induction: depth 10
prove_pdr: mode prove
cover: mode cover
cover: depth 40

[engines]
prove_induction: smtbmc yices
prove_pdr: abc pdr
cover: smtbmc yices

[script]
safety: read_slang cist_pkg.sv cist_ringctl_if.sv cist_img_if.sv cist_ring_if.sv cist_verdict_if.sv cist_fifo.sv cist_ring_head.sv cist_ring_head_fv.sv --top cist_ring_head_fv -G RING_HOPS=3
progress: read_slang cist_pkg.sv cist_ringctl_if.sv cist_img_if.sv cist_ring_if.sv cist_verdict_if.sv cist_fifo.sv cist_ring_head.sv cist_ring_head_fv.sv --top cist_ring_head_fv -G RING_HOPS=3 -G READY_GAP=2 -G HELPERS=0
cover: read_slang cist_pkg.sv cist_ringctl_if.sv cist_img_if.sv cist_ring_if.sv cist_verdict_if.sv cist_fifo.sv cist_ring_head.sv cist_ring_head_fv.sv --top cist_ring_head_fv -G RING_HOPS=3
prep -top cist_ring_head_fv

[files]
rtl/pkg/cist_pkg.sv
rtl/if/cist_ringctl_if.sv
rtl/if/cist_img_if.sv
rtl/if/cist_ring_if.sv
rtl/if/cist_verdict_if.sv
rtl/common/cist_fifo.sv
rtl/global/cist_ring_head.sv
formal/ring_head/cist_ring_head_fv.sv
