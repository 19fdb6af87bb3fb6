// ============================================================================
// tb_basic.S : loads, stores, multiply and a taken branch for the testbench
// ============================================================================

  .section .text
  .globl _start
_start:
  .dword 0, 0, 0, 0
entry:
  addi  x5, x0, 1
  slli  x5, x5, 31
  lui   x6, 0x10
  add   x5, x5, x6
  ld    x7, 0(x5)
  addi  x8, x7, 5
  sd    x8, 8(x5)
  lw    x9, 12(x5)
  mul   x10, x8, x9
  sb    x10, 16(x5)
  sh    x9, 22(x5)
  beq   x0, x0, skip
  addi  x11, x0, 99
skip:
  lbu   x12, 16(x5)
  lh    x13, 22(x5)
  sw    x13, 28(x5)
  fence
snippet_last:
  add   x14, x12, x7
  j     .
