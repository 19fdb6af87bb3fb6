# ============================================================================
# cov_crc_bits.S : bitwise CRC-32C over a scratch buffer
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  BYTES, 12

# Pointers, register and polynomial
  la    s0, message
  li    s1, BYTES
  li    s2, -1
  li    s3, 0x82f63b78
  li    s5, 0xffffffff

byte:
  lbu   t0, 0(s0)
  xor   s2, s2, t0
  li    t1, 8
bit:
  andi  t2, s2, 1
  srli  s2, s2, 1
  neg   t2, t2
  and   t2, t2, s3
  xor   s2, s2, t2
  addi  t1, t1, -1
  bnez  t1, bit
  and   s2, s2, s5
  sb    s2, 0(s0)
  addi  s0, s0, 1
  addi  s1, s1, -1
  bnez  s1, byte

  xor   s2, s2, s5

  snippet_end s2

  .data
  .balign 8
message:
  .ascii "123456789abcdefghijklmnopqrstuvwxyz0123456789ABCDEFGHIJKLMNOPQRSTU"
  .balign 8
