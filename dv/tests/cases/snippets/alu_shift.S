# ============================================================================
# alu_shift.S : integer ALU, shift and word operations
# ============================================================================

  .include "snippet.inc"
  snippet_start

# Operand seeds
  li    s0, 0x0123456789abcdef
  li    s1, 0xfedcba9876543210
  li    s2, -1
  li    s3, 0x8000000000000000
  li    s4, 63
  li    s5, 0x7fffffff
  li    s6, 33

# Register forms
  add   t0, s0, s1
  sub   t1, s0, s1
  sub   t2, s3, s2
  and   t3, s0, s1
  or    t4, s0, s3
  xor   t5, s1, s2
  slt   t6, s3, s0
  sltu  a0, s3, s0
  slt   a1, s2, x0
  sltu  a2, x0, s2
  sll   a3, s0, s4
  srl   a4, s3, s4
  sra   a5, s3, s4
  sll   a6, s1, s6
  srl   a7, s1, s6
  sra   s7, s1, s6
  add   s8, s2, s3
  xor   s9, s8, t0
  or    s10, t1, t2
  and   s11, s10, s2

# Immediate forms
  addi  t0, s0, -2048
  addi  t1, s5, 2047
  andi  t2, s1, -256
  ori   t3, s0, 0x7ff
  xori  t4, s0, -1
  slti  t5, s3, 0
  slti  t6, s0, -1
  sltiu a0, s0, -1
  sltiu a1, x0, 1
  slli  a2, s0, 63
  slli  a3, s1, 1
  srli  a4, s2, 1
  srli  a5, s3, 63
  srai  a6, s3, 17
  srai  a7, s1, 40

# Word forms
  addw  t0, s5, s2
  addw  t1, s5, s5
  subw  t2, x0, s5
  sllw  t3, s0, s6
  srlw  t4, s1, s6
  sraw  t5, s1, s6
  sraw  t6, s3, s4
  addiw a0, s5, 1
  addiw a1, s3, -1
  slliw a2, s5, 31
  srliw a3, s2, 31
  sraiw a4, s1, 12
  sraiw a5, s0, 0

# Upper immediates
  lui   a6, 0x80000
  lui   a7, 0x7ffff
  auipc s7, 0
  auipc s8, 0xfffff
  sub   s9, s7, s8

# Xorshift mixing loop
  li    a3, 96
  li    a4, 0x9e3779b97f4a7c15
  li    a7, 0
  mv    a5, s0
1:
  slli  a6, a5, 13
  xor   a5, a5, a6
  srli  a6, a5, 7
  xor   a5, a5, a6
  slli  a6, a5, 17
  xor   a5, a5, a6
  add   a7, a7, a5
  sll   t0, a5, a5
  sra   t1, a4, a5
  srlw  t2, a5, a3
  sraw  t3, a7, a5
  subw  t4, a7, a5
  sltu  t5, a5, a4
  slt   t6, a5, a4
  or    a0, t0, t1
  and   a1, t2, t3
  add   a4, a4, t5
  sub   a4, a4, t6
  xor   a7, a7, a0
  addw  a2, a1, t4
  addi  a3, a3, -1
  bnez  a3, 1b

  snippet_end a7
