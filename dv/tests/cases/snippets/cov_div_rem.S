# ============================================================================
# cov_div_rem.S : divide and remainder with zero and overflow divisors
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 77

# Operands and accumulator
  li    s0, 0x7654321076543210
  li    s1, 3
  li    s2, ROUNDS
  li    s3, 0
  li    s5, -1
  li    s6, 0x8000000000000000

loop:
  div   t0, s0, s1
  divu  t1, s0, s1
  rem   t2, s0, s1
  remu  t3, s0, s1
  divw  t4, s0, s1
  remuw t5, s0, s1
  add   s3, s3, t0
  xor   s3, s3, t1
  add   s3, s3, t2
  xor   s3, s3, t3
  add   s3, s3, t4
  xor   s3, s3, t5

# Divisor of zero every eighth round, overflow every sixteenth
  andi  t6, s2, 7
  bnez  t6, 1f
  div   a0, s0, x0
  remu  a1, s0, x0
  add   s3, s3, a0
  xor   s3, s3, a1
1:
  andi  t6, s2, 15
  bnez  t6, 2f
  div   a2, s6, s5
  rem   a3, s6, s5
  divw  a4, s6, s5
  add   s3, s3, a2
  xor   s3, s3, a3
  add   s3, s3, a4
2:
  xor   s0, s0, s3
  addi  s1, s1, 7
  addi  s2, s2, -1
  bnez  s2, loop

  snippet_end s3
