# ============================================================================
# cov_half_word.S : halfword loads and stores with sign handling
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 6
  .equ  HALVES, 17

# Counters
  li    s0, ROUNDS
  li    s3, 0x1234

round:
  la    t0, halves
  li    t2, HALVES
scan:
  lh    t3, 0(t0)
  lhu   t4, 0(t0)
  sub   t5, t4, t3
  add   s3, s3, t5
  mulw  t6, t3, t3
  xor   s3, s3, t6
  add   t3, t3, s3
  sh    t3, 0(t0)
  addi  t0, t0, 2
  addi  t2, t2, -1
  bnez  t2, scan
  addi  s0, s0, -1
  bnez  s0, round

  snippet_end s3

  .data
  .balign 8
halves:
  .dword 0x8000ffff00017fff, 0x1234edcb8001fffe, 0x0000800080007fff, 0x5a5aa5a5c3c33c3c
  .dword 0x0102030405060708, 0xf0e0d0c0b0a09080, 0x7ffe0002fffd0003, 0x00ff00ffff00ff00
