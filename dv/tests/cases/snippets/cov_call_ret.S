# ============================================================================
# cov_call_ret.S : recursive calls with a stack in scratch
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 11
  .equ  DEPTH,  3

# Stack and counters
  li    sp, SCR_TOP
  li    s0, ROUNDS
  li    s1, 0
  li    s2, 0
  li    s3, 0

loop:
  li    a0, DEPTH
  mv    a1, s0
  call  descend
  add   s1, s1, a0
  slli  t0, s1, 7
  xor   s1, s1, t0
  addi  s0, s0, -1
  bnez  s0, loop

  snippet_end s1

# Sum of a tree of calls two wide, mixed with the seed in a1
descend:
  addi  sp, sp, -32
  sd    ra, 24(sp)
  sd    s2, 16(sp)
  sd    s3, 8(sp)
  mv    s2, a0
  li    t0, 2
  bge   a0, t0, 1f
  add   a0, a0, a1
  j     2f
1:
  addi  a0, s2, -1
  call  descend
  mv    s3, a0
  addi  a0, s2, -2
  call  descend
  add   a0, a0, s3
  xor   a0, a0, s2
2:
  ld    s3, 8(sp)
  ld    s2, 16(sp)
  ld    ra, 24(sp)
  addi  sp, sp, 32
  ret
