# ============================================================================
# cov_matrix.S : 4 x 4 integer matrix products in scratch
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 1
  .equ  N,      4

# Rounds of C = A x B, then A = C
  li    s0, ROUNDS
  li    s6, 0
round:
  la    s1, mat_a
  la    s2, mat_b
  la    s3, mat_c
  li    s4, 0
row:
  li    s5, 0
column:
  li    t0, 0
  li    t1, 0
inner:
# A[i][k] and B[k][j]
  slli  t2, s4, 2
  add   t2, t2, t1
  slli  t2, t2, 3
  add   t2, t2, s1
  ld    t3, 0(t2)
  slli  t4, t1, 2
  add   t4, t4, s5
  slli  t4, t4, 3
  add   t4, t4, s2
  ld    t5, 0(t4)
  mul   t6, t3, t5
  add   t0, t0, t6
  addi  t1, t1, 1
  li    t2, N
  bne   t1, t2, inner

  slli  t2, s4, 2
  add   t2, t2, s5
  slli  t2, t2, 3
  add   t2, t2, s3
  sd    t0, 0(t2)
  add   s6, s6, t0
  addi  s5, s5, 1
  li    t2, N
  bne   s5, t2, column
  addi  s4, s4, 1
  bne   s4, t2, row

# Copy C into A
  li    t1, N * N
  mv    t2, s3
  mv    t3, s1
copy:
  ld    t4, 0(t2)
  sd    t4, 0(t3)
  addi  t2, t2, 8
  addi  t3, t3, 8
  addi  t1, t1, -1
  bnez  t1, copy

  addi  s0, s0, -1
  bnez  s0, round

  snippet_end s6

  .data
  .balign 8
mat_a:
  .dword 1, 2, 3, 4
  .dword -5, 6, -7, 8
  .dword 9, 10, 11, 12
  .dword 0x100000001, -1, 0, 13
mat_b:
  .dword 2, 0, 1, -3
  .dword 1, 1, 0, 5
  .dword -4, 2, 2, 0
  .dword 7, 3, -1, 1

  .bss
  .balign 8
mat_c:
  .skip 128
