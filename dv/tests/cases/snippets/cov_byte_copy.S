# ============================================================================
# cov_byte_copy.S : byte loads and stores between scratch buffers
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 2
  .equ  BYTES,  31

# Pointers and counters
  li    s0, ROUNDS
  li    s3, 0

round:
  la    t0, source
  la    t1, target
  li    t2, BYTES
copy:
  lb    t3, 0(t0)
  lbu   t4, 0(t0)
  add   s3, s3, t3
  xor   s3, s3, t4
  addi  t5, t3, 1
  sb    t5, 0(t1)
  sb    t4, 0(t0)
  addi  t0, t0, 1
  addi  t1, t1, 1
  addi  t2, t2, -1
  bnez  t2, copy

# Swap the buffer roles by copying back with a twist
  la    t0, target
  la    t1, source
  li    t2, BYTES
back:
  lbu   t3, 0(t0)
  xori  t3, t3, 0x5a
  sb    t3, 0(t1)
  addi  t0, t0, 1
  addi  t1, t1, 1
  addi  t2, t2, -1
  bnez  t2, back

  addi  s0, s0, -1
  bnez  s0, round

  snippet_end s3

  .data
  .balign 8
source:
  .dword 0x8091a2b3c4d5e6f7, 0x0123456789abcdef, 0xfffefdfcfbfaf9f8, 0x7f6e5d4c3b2a1908
  .dword 0x8000800080008000, 0x7fff7fff7fff7fff, 0x00ff00ff80ff00ff, 0xff00ff007f00ff00

  .bss
  .balign 8
target:
  .skip 64
