# ============================================================================
# cov_branch_tree.S : decision tree on a linear congruential sequence
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 79

# Generator constants and counters
  li    s0, 0x2545f4914f6cdd1d
  li    s1, 6364136223846793005
  li    s2, 1442695040888963407
  li    s3, ROUNDS
  li    s4, 0
  li    s5, 0

loop:
  mul   s0, s0, s1
  add   s0, s0, s2
  srli  t0, s0, 60

# Three levels on the top four bits
  li    t1, 8
  bltu  t0, t1, low
  li    t1, 12
  bgeu  t0, t1, top
  addi  s4, s4, 3
  j     level3
top:
  addi  s4, s4, 5
  j     level3
low:
  li    t1, 4
  blt   t0, t1, lowest
  xori  s4, s4, 0x55
  j     level3
lowest:
  addi  s5, s5, 1

level3:
  andi  t2, t0, 1
  beqz  t2, even
  slli  t3, s4, 1
  add   s4, s4, t3
  j     tail
even:
  srli  s4, s4, 1
  bne   s4, x0, tail
  li    s4, 7

tail:
  addi  s3, s3, -1
  bge   s3, x0, loop

  slli  s5, s5, 32
  xor   s4, s4, s5

  snippet_end s4
