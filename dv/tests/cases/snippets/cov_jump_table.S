# ============================================================================
# cov_jump_table.S : indirect jumps through a table in the image
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 66

# Table, seed and counters
  la    s0, table
  li    s1, 0xace1
  li    s2, ROUNDS
  li    s3, 0
  li    s5, 0xb400

loop:
# Galois LFSR picks the case
  andi  t0, s1, 1
  srli  s1, s1, 1
  beqz  t0, 1f
  xor   s1, s1, s5
1:
  andi  t1, s1, 7
  slli  t1, t1, 3
  add   t1, t1, s0
  ld    t2, 0(t1)
  jr    t2

case0:
  addi  s3, s3, 1
  j     next
case1:
  slli  s3, s3, 1
  j     next
case2:
  xori  s3, s3, 0x2d
  j     next
case3:
  add   s3, s3, s1
  j     next
case4:
  sub   s3, s3, s1
  j     next
case5:
  srli  t3, s3, 3
  xor   s3, s3, t3
  j     next
case6:
  addiw s3, s3, -77
  j     next
case7:
  or    s3, s3, s1

next:
  addi  s2, s2, -1
  bnez  s2, loop

  snippet_end s3

  .section .rodata
  .balign 8
table:
  .dword case0, case1, case2, case3, case4, case5, case6, case7
