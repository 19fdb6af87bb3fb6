# ============================================================================
# cov_straight.S : long straight-line code across many image rows
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 4
  .equ  BLOCKS, 52

# Seeds
  li    s0, 0x243f6a8885a308d3
  li    s1, 0x13198a2e03707344
  li    s2, ROUNDS
  li    s3, 0
  li    t0, 0

# Unrolled mixing, so that every fetch misses the line buffer
loop:
  .rept BLOCKS
  add   s3, s3, s0
  xor   s0, s0, s1
  slli  s1, s1, 1
  sltu  t0, s1, s0
  add   s1, s1, t0
  srli  t1, s3, 7
  xor   s3, s3, t1
  addi  s0, s0, 0x35
  .endr
  addi  s2, s2, -1
  bnez  s2, loop

  snippet_end s3
