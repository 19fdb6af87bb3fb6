# ============================================================================
# load_store.S : every load and store size against a scratch template
# ============================================================================

  .include "snippet.inc"
  snippet_start

# Pointers and counters
  la    s0, template
  la    s1, results
  la    s2, constants
  li    s3, 8
  li    s4, 0
  li    s9, 0

row:
# Byte loads at every offset
  li    s5, 0
bytes:
  add   t0, s0, s5
  lb    a0, 0(t0)
  lbu   a1, 0(t0)
  add   s9, s9, a0
  xor   s9, s9, a1
  add   t1, s1, s5
  sb    a0, 0(t1)
  addi  s5, s5, 1
  bne   s5, s3, bytes

# Halfword loads at even offsets
  lh    a2, 0(s0)
  lhu   a3, 2(s0)
  lh    a4, 4(s0)
  lhu   a5, 6(s0)
  sh    a2, 8(s1)
  sh    a3, 10(s1)
  sh    a4, 12(s1)
  sh    a5, 14(s1)

# Word loads on both halves
  lw    a6, 0(s0)
  lwu   a7, 4(s0)
  lwu   t2, 0(s0)
  lw    t3, 4(s0)
  sw    a6, 16(s1)
  sw    a7, 20(s1)
  sw    t2, 24(s1)
  sw    t3, 28(s1)

# Doubleword and image constant
  ld    t4, 0(s0)
  slli  t5, s4, 3
  add   t5, t5, s2
  ld    t6, 0(t5)
  xor   t4, t4, t6
  sd    t4, 32(s1)
  add   s9, s9, t4

# Read back the stored row
  ld    a0, 0(s1)
  ld    a1, 8(s1)
  ld    a2, 16(s1)
  ld    a3, 24(s1)
  ld    a4, 32(s1)
  xor   s9, s9, a0
  add   s9, s9, a1
  xor   s9, s9, a2
  add   s9, s9, a3
  xor   s9, s9, a4

  addi  s0, s0, 8
  addi  s1, s1, 40
  addi  s4, s4, 1
  bne   s4, s3, row

# Overwrite the template in place
  la    s0, template
  sd    s9, 0(s0)
  sw    s9, 12(s0)
  sh    s9, 22(s0)
  sb    s9, 31(s0)
  ld    a0, 0(s0)
  lwu   a1, 12(s0)
  lhu   a2, 22(s0)
  lbu   a3, 31(s0)
  add   s9, s9, a1
  xor   s9, s9, a2
  add   s9, s9, a3
  xor   s9, s9, a0

  snippet_end s9

  .section .rodata
  .balign 8
constants:
  .dword 0x0f1e2d3c4b5a6978
  .dword 0x8877665544332211
  .dword 0xdeadbeefcafef00d
  .dword 0x0000000100000001
  .dword 0xffffffff00000000
  .dword 0x00000000ffffffff
  .dword 0x5555aaaa5555aaaa
  .dword 0x8000000000000001

  .data
  .balign 8
template:
  .dword 0x8091a2b3c4d5e6f7
  .dword 0x0123456789abcdef
  .dword 0xfffefdfcfbfaf9f8
  .dword 0x7f6e5d4c3b2a1908
  .dword 0x8000800080008000
  .dword 0x7fff7fff7fff7fff
  .dword 0x00ff00ff80ff00ff
  .dword 0xff00ff007f00ff00

  .bss
  .balign 8
results:
  .skip 320
