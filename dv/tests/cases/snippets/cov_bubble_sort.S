# ============================================================================
# cov_bubble_sort.S : unsigned bubble sort of a scratch array
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  COUNT, 17

# Passes over the array
  la    s0, values
  li    s1, COUNT - 1
  li    s3, 0
pass:
  mv    t0, s0
  mv    t1, s1
step:
  ld    t2, 0(t0)
  ld    t3, 8(t0)
  bgeu  t3, t2, keep
  sd    t3, 0(t0)
  sd    t2, 8(t0)
  addi  s3, s3, 1
keep:
  addi  t0, t0, 8
  addi  t1, t1, -1
  bnez  t1, step
  addi  s1, s1, -1
  bnez  s1, pass

# Sum of the sorted array
  mv    t0, s0
  li    t1, COUNT
fold:
  ld    t2, 0(t0)
  add   s3, s3, t2
  addi  t0, t0, 8
  addi  t1, t1, -1
  bnez  t1, fold

  snippet_end s3

  .data
  .balign 8
values:
  .dword 0x3a61b2c4d5e6f708, 0xffffffffffffffd6, 0x7fffffffffffffff, 17
  .dword 0x8000000000000000, 0x0000000100000000, 0xffffffffffffffff, 0x123456789
  .dword 0xfedcba9876543210, 0, 99, 0xffffffffffffff9d
  .dword 0x00ff00ff00ff00ff, 0x5a5a5a5a5a5a5a5a, 0xffffffffa5a5a5a6, 1
  .dword 0x0123456789abcdef
