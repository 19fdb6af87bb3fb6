# ============================================================================
# mixed_loop.S : sort, hash and copy over a scratch array
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  COUNT, 24

# Insertion sort of the template array, signed
  la    s0, values
  li    s1, COUNT
  li    s2, 1
sort_outer:
  slli  t0, s2, 3
  add   t0, t0, s0
  ld    t1, 0(t0)
  mv    t2, t0
sort_inner:
  beq   t2, s0, sort_place
  ld    t3, -8(t2)
  bge   t1, t3, sort_place
  sd    t3, 0(t2)
  addi  t2, t2, -8
  j     sort_inner
sort_place:
  sd    t1, 0(t2)
  addi  s2, s2, 1
  bne   s2, s1, sort_outer

# Multiplicative hash of the sorted array
  li    s3, 0xcbf29ce484222325
  li    s4, 0x100000001b3
  li    s2, 0
  mv    t0, s0
hash:
  ld    t1, 0(t0)
  xor   s3, s3, t1
  mul   s3, s3, s4
  mulhu t2, s3, t1
  add   s3, s3, t2
  addi  t0, t0, 8
  addi  s2, s2, 1
  bne   s2, s1, hash

# Byte copy with a running checksum
  la    t0, values
  la    t1, copy
  li    s5, COUNT * 8
  li    s6, 0
copy_loop:
  lbu   t2, 0(t0)
  add   s6, s6, t2
  slli  t3, s6, 5
  sub   s6, t3, s6
  sb    t2, 0(t1)
  addi  t0, t0, 1
  addi  t1, t1, 1
  addi  s5, s5, -1
  bnez  s5, copy_loop

# Words of the copy folded with the hash
  la    t0, copy
  li    s5, COUNT * 2
  li    s7, 0
fold:
  lw    t2, 0(t0)
  divuw t3, t2, s2
  remw  t4, t2, s2
  addw  s7, s7, t3
  xor   s7, s7, t4
  addi  t0, t0, 4
  addi  s5, s5, -1
  bnez  s5, fold

  xor   s3, s3, s6
  add   s3, s3, s7

  snippet_end s3

  .data
  .balign 8
values:
  .dword 0x3a61b2c4d5e6f708
  .dword -42
  .dword 0x7fffffffffffffff
  .dword 17
  .dword 0x8000000000000000
  .dword 0x0000000100000000
  .dword -1
  .dword 0x123456789
  .dword 0xfedcba9876543210
  .dword 0
  .dword 99
  .dword -99
  .dword 0x00ff00ff00ff00ff
  .dword 0x5a5a5a5a5a5a5a5a
  .dword -0x5a5a5a5a
  .dword 1
  .dword 0x4000000000000000
  .dword -0x4000000000000000
  .dword 0x1111111111111111
  .dword 0x2222222222222222
  .dword -3
  .dword 65536
  .dword 0x0badc0de
  .dword -0x0badc0de

  .bss
  .balign 8
copy:
  .skip COUNT * 8
