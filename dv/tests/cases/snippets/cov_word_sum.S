# ============================================================================
# cov_word_sum.S : word loads, stores and 32-bit arithmetic
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 5
  .equ  WORDS,  17

# Counters
  li    s0, ROUNDS
  li    s3, 0
  li    s4, 0x7fffffff

round:
  la    t0, words
  li    t2, WORDS
scan:
  lw    t3, 0(t0)
  lwu   t4, 4(t0)
  addw  t5, t3, s4
  subw  t6, t4, t3
  sllw  a0, t3, t2
  srlw  a1, t4, t2
  sraw  a2, t3, t2
  add   s3, s3, t5
  xor   s3, s3, t6
  add   s3, s3, a0
  xor   s3, s3, a1
  add   s3, s3, a2
  addw  t3, t3, t6
  sw    t3, 0(t0)
  addi  t0, t0, 4
  addi  t2, t2, -1
  bnez  t2, scan
  addi  s0, s0, -1
  bnez  s0, round

  snippet_end s3

  .data
  .balign 8
words:
  .dword 0x800000007fffffff, 0xffffffff00000001, 0x1234567887654321, 0x00000000ffffffff
  .dword 0xdeadbeefcafef00d, 0x0badc0de12345678, 0x7ffffffe80000001, 0x55555555aaaaaaaa
# Read only by the upper-half load of the last word
  .dword 0
