# ============================================================================
# branch_jump.S : conditional branches, calls and indirect jumps
# ============================================================================

  .include "snippet.inc"
  snippet_start

# Loop state
  li    s0, 0xace1
  li    s1, 160
  li    s2, 0
  li    s3, 0x5a5a
  li    s5, 0xb400
  li    s6, -300
  la    s4, jump_table
  li    sp, SCR_TOP

loop:
# Galois LFSR step
  andi  t0, s0, 1
  srli  s0, s0, 1
  beqz  t0, 1f
  xor   s0, s0, s5
1:

# Equality on bit 7
  andi  t1, s0, 0xff
  andi  t2, s0, 0x7f
  beq   t1, t2, 2f
  addi  s2, s2, 3
2:
  bne   t1, t2, 3f
  addi  s2, s2, 5
3:

# Signed order on a sign-extended field
  slli  t3, s0, 48
  srai  t3, t3, 48
  blt   t3, s6, 4f
  xor   s2, s2, t3
4:
  bge   t3, s3, 5f
  addi  s2, s2, -7
5:

# Unsigned order against the same field
  bltu  t3, s3, 6f
  slli  t4, s2, 1
  add   s2, s2, t4
6:
  bgeu  s0, s3, 7f
  srli  s2, s2, 1
7:

# Indirect call through the table
  andi  t4, s0, 3
  slli  t4, t4, 3
  add   t4, t4, s4
  ld    t5, 0(t4)
  jalr  ra, 0(t5)

# Direct call with a stack frame
  jal   ra, leaf

  addi  s1, s1, -1
  bnez  s1, loop

  snippet_end s2

# Jump targets
case0:
  addi  s2, s2, 11
  ret
case1:
  xori  s2, s2, 0x3c
  ret
case2:
  slli  s2, s2, 2
  srli  s2, s2, 3
  ret
case3:
  sub   s2, s3, s2
  jr    ra

leaf:
  addi  sp, sp, -16
  sd    ra, 8(sp)
  sd    s2, 0(sp)
  andi  t6, s2, 1
  beqz  t6, 8f
  ld    a0, 0(sp)
  add   s2, s2, a0
  j     9f
8:
  lw    a0, 0(sp)
  sub   s2, s2, a0
9:
  ld    ra, 8(sp)
  addi  sp, sp, 16
  ret

  .section .rodata
  .balign 8
jump_table:
  .dword case0
  .dword case1
  .dword case2
  .dword case3
