# ============================================================================
# cov_fib_mod.S : Fibonacci terms modulo a prime with word operations
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  TERMS, 128

# Terms, modulus and table pointer
  li    s0, 0
  li    s1, 1
  li    s2, TERMS
  li    s3, 1000003
  la    s4, terms
  li    s5, 0

loop:
  addw  t0, s0, s1
  remuw t0, t0, s3
  mulw  t1, t0, t0
  remw  t1, t1, s3
  add   s5, s5, t1
  andi  t2, s2, 31
  slli  t2, t2, 2
  add   t2, t2, s4
  sw    t0, 0(t2)
  mv    s0, s1
  mv    s1, t0
  addi  s2, s2, -1
  bnez  s2, loop

# Sum the table back
  li    t3, 32
  mv    t2, s4
sum:
  lwu   t4, 0(t2)
  add   s5, s5, t4
  addi  t2, t2, 4
  addi  t3, t3, -1
  bnez  t3, sum

  snippet_end s5

  .bss
  .balign 8
terms:
  .skip 128
