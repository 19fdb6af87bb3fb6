# ============================================================================
# cov_compare.S : set-less-than in every form over signed edges
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 66

# Seeds
  li    s0, 0x7ffffffffffffff0
  li    s1, -5
  li    s2, ROUNDS
  li    s3, 0

loop:
  slt   t0, s0, s1
  sltu  t1, s0, s1
  slti  t2, s0, -1
  sltiu t3, s1, 100
  slt   t4, s1, s0
  sltu  t5, s1, s0
  slti  t6, s1, 2047
  sltiu a0, s0, -1
  sltu  a1, x0, s3
  slli  t1, t1, 1
  slli  t2, t2, 2
  slli  t3, t3, 3
  slli  t4, t4, 4
  slli  t5, t5, 5
  slli  t6, t6, 6
  slli  a0, a0, 7
  or    t0, t0, t1
  or    t2, t2, t3
  or    t4, t4, t5
  or    t6, t6, a0
  or    t0, t0, t2
  or    t4, t4, t6
  or    t0, t0, t4
  add   s3, s3, t0
  add   s3, s3, a1
  addi  s0, s0, 3
  addi  s1, s1, 1
  addi  s2, s2, -1
  bnez  s2, loop

  snippet_end s3
