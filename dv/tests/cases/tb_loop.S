// ============================================================================
// tb_loop.S : short loop with stores and a divide for the testbench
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
  addi  x10, x0, 6
  addi  x11, x0, 0
  ld    x12, 0(x5)
loop:
  add   x11, x11, x12
  slli  x12, x12, 3
  xor   x12, x12, x10
  sd    x11, 32(x5)
  addi  x5, x5, 8
  addi  x10, x10, -1
  andi  x13, x10, 1
  bne   x13, x0, odd
  sub   x11, x11, x10
odd:
  bne   x10, x0, loop
  divu  x14, x11, x12
  remu  x15, x11, x12
  fence
snippet_last:
  mulh  x16, x14, x15
  j     .
