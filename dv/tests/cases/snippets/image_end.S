# ============================================================================
# image_end.S : last instruction at the end of a 1040-byte image
# ============================================================================

  .include "snippet.inc"
  snippet_start

  .equ  IMAGE_LENGTH, 1040
  .equ  TAIL_BYTES,   20

# Seeds
  li    s0, 0x243f6a8885a308d3
  li    s1, 0x13198a2e03707344
  li    s2, SCR_BASE
  li    s3, 0

# Straight-line mixing
# Sized so that the fence, the last counted instruction and the loop end
# exactly at IMAGE_LENGTH, because a core may fetch past the image end.
  .rept (IMAGE_LENGTH - 0x20 - TAIL_BYTES - (. - _start)) / 16
  add   s3, s3, s0
  xor   s0, s0, s1
  slli  s1, s1, 1
  sltu  t0, s1, s0
  .endr

  .rept (IMAGE_LENGTH - 0x20 - TAIL_BYTES - (. - _start)) / 4
  add   s3, s3, t0
  .endr

  sd    s3, 0(s2)
  ld    s4, 0(s2)
  snippet_end s4
