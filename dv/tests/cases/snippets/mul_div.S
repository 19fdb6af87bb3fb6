# ============================================================================
# mul_div.S : multiply and divide over signed and unsigned corners
# ============================================================================

  .include "snippet.inc"
  snippet_start

# Every operand pair of the table
  la    s0, operands
  li    s1, 0
  li    s2, 10
  li    s3, 0
outer:
  slli  t0, s1, 3
  add   t0, t0, s0
  ld    s4, 0(t0)
  li    s5, 0
inner:
  slli  t1, s5, 3
  add   t1, t1, s0
  ld    s6, 0(t1)

  mul    a0, s4, s6
  mulh   a1, s4, s6
  mulhsu a2, s4, s6
  mulhu  a3, s4, s6
  mulw   a4, s4, s6
  div    a5, s4, s6
  divu   a6, s4, s6
  rem    a7, s4, s6
  remu   t2, s4, s6
  divw   t3, s4, s6
  divuw  t4, s4, s6
  remw   t5, s4, s6
  remuw  t6, s4, s6

  xor   s3, s3, a0
  add   s3, s3, a1
  xor   s3, s3, a2
  add   s3, s3, a3
  xor   s3, s3, a5
  add   s3, s3, a7
  slli  s7, s3, 7
  srli  s3, s3, 57
  or    s3, s3, s7

  addi  s5, s5, 1
  bne   s5, s2, inner
  addi  s1, s1, 1
  bne   s1, s2, outer

# Result kept in scratch
  li    s8, SCR_BASE
  sd    s3, 0(s8)
  sw    t6, 8(s8)

  snippet_end s3

  .section .rodata
  .balign 8
operands:
  .dword 0
  .dword 1
  .dword -1
  .dword 0x8000000000000000
  .dword 0x7fffffffffffffff
  .dword 0xffffffff80000000
  .dword 0x000000007fffffff
  .dword 0x00000000ffffffff
  .dword 0x0123456789abcdef
  .dword -7
