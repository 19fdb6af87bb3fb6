# ============================================================================
# cov_add_chain.S : dependent add and subtract chains
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 86

# Seeds
  li    s0, 0x0123456789abcdef
  li    s1, 0x0fedcba987654321
  li    s2, ROUNDS
  li    s3, 0

chain:
  add   t0, s0, s1
  sub   t1, s0, s1
  addi  t2, t0, -273
  add   s0, t1, t2
  sub   s1, t0, s0
  addiw t3, s1, 1023
  addw  s3, s3, t3
  subw  t4, s3, t0
  add   s3, s3, t4
  addi  s2, s2, -1
  bnez  s2, chain

  xor   s0, s0, s1
  add   s0, s0, s3

  snippet_end s0
