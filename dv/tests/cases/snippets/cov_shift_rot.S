# ============================================================================
# cov_shift_rot.S : shifts by register and immediate, rotates
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  ROUNDS, 78

# Seeds
  li    s0, 0x8badf00d5eed1234
  li    s1, 0
  li    s2, ROUNDS
  li    s4, 64

loop:
# Rotate left by a running amount
  andi  t0, s2, 63
  sll   t1, s0, t0
  sub   t2, s4, t0
  srl   t3, s0, t2
  or    s0, t1, t3

# Arithmetic and word shifts
  srai  t4, s0, 13
  sraw  t5, s0, t0
  srlw  t6, s0, t0
  sllw  a0, s0, t0
  slliw a1, s0, 7
  srliw a2, s0, 9
  sraiw a3, s0, 31
  add   s1, s1, t4
  xor   s1, s1, t5
  add   s1, s1, t6
  xor   s1, s1, a0
  add   s1, s1, a1
  xor   s1, s1, a2
  sub   s1, s1, a3

  addi  s2, s2, -1
  bnez  s2, loop

  snippet_end s1
