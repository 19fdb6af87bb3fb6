# ============================================================================
# cov_mul_acc.S : every multiply form in an accumulate loop
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 95

# Operands and accumulators
  li    s0, 0x9e3779b97f4a7c15
  li    s1, -0x3c6ef372fe94f82b
  li    s2, ROUNDS
  li    s3, 0
  li    s4, 0

loop:
  mul   t0, s0, s1
  mulh  t1, s0, s1
  mulhu t2, s0, s1
  mulhsu t3, s1, s0
  mulw  t4, s0, s1
  add   s3, s3, t0
  xor   s4, s4, t1
  add   s3, s3, t2
  xor   s4, s4, t3
  add   s3, s3, t4
  xor   s0, s0, s3
  addi  s1, s1, 0x5bd
  addi  s2, s2, -1
  bnez  s2, loop

  xor   s3, s3, s4

  snippet_end s3
