# ==========================================================================
# smc_rewrite.S : loop that rewrites two of its instructions
# ==========================================================================

  .equ PASSES, 150
  .equ REPEAT, 16
  .equ FACTOR, 3

  .text
  .globl main
main:
  addi  sp, sp, -80
  sd    s0, 0(sp)
  sd    s1, 8(sp)
  sd    s2, 16(sp)
  sd    s3, 24(sp)
  sd    s4, 32(sp)
  sd    s5, 40(sp)
  sd    s6, 48(sp)
  sd    s7, 56(sp)
  sd    s8, 64(sp)
  sd    s11, 72(sp)

  li    s0, PASSES
  la    s3, counter
  la    s4, patch
  la    s5, variants
  la    s11, patch_edge
  li    s6, 0
  li    s7, FACTOR
  li    s1, 0
  li    s2, 1
  li    s8, 0
  li    a1, 0
  li    a2, 0

# --------------------------------------------------------------------------
# Run both sites, rewrite them, fence.i, run them again
# --------------------------------------------------------------------------

# The first site is the sixth micro-op of its window under the decoder
# model, so its two- and three-micro-op encodings are split across two lines.
  .balign 32
pass:
  li    t0, REPEAT
body:
  add   a1, a1, t0
  xor   a2, a2, a1
  mul   a3, a1, a2
  add   a2, a2, a3
  .option push
  .option norvc
patch:
  addi  s1, s1, 1
  .option pop
  addi  t0, t0, -1
  bnez  t0, body

# The second site starts at byte 30 of a lower window and ends in the upper
# window of the same line. Its encodings differ in their upper half only,
# so the one store that rewrites it lands in the upper window, and the
# invalidation must still remove the run of the lower window.
  li    t0, REPEAT
  j     edge

  .balign 64
  .fill 15, 2, 0x0001
  .option push
  .option norvc
edge:
patch_edge:
  addi  s8, s8, 1
  .option pop
  addi  t0, t0, -1
  bnez  t0, edge

# Next variant of both sites, in turn
  addi  s6, s6, 1
  li    t1, 3
  bltu  s6, t1, 1f
  li    s6, 0
1:
  slli  t1, s6, 2
  add   t1, s5, t1
  lw    t2, 0(t1)
  sw    t2, 0(s4)
  lhu   t2, 14(t1)
  sh    t2, 2(s11)
  fence.i
  addi  s0, s0, -1
  bnez  s0, pass

# --------------------------------------------------------------------------
# Check the effect of every variant
# --------------------------------------------------------------------------

# Passes run variants 0, 1, 2, 0, ... so PASSES / 3 passes run each one.
  li    t0, PASSES / 3 * REPEAT
  li    a0, 1
  bne   s1, t0, 9f
  li    t1, PASSES / 3 * REPEAT * 7
  bne   s8, t1, 9f

  li    t1, 1
2:
  mul   t1, t1, s7
  addi  t0, t0, -1
  bnez  t0, 2b
  bne   s2, t1, 9f

  li    t0, PASSES / 3 * REPEAT * FACTOR
  lw    t1, 0(s3)
  bne   t1, t0, 9f
  li    a0, 0

9:
  ld    s0, 0(sp)
  ld    s1, 8(sp)
  ld    s2, 16(sp)
  ld    s3, 24(sp)
  ld    s4, 32(sp)
  ld    s5, 40(sp)
  ld    s6, 48(sp)
  ld    s7, 56(sp)
  ld    s8, 64(sp)
  ld    s11, 72(sp)
  addi  sp, sp, 80
  ret

# --------------------------------------------------------------------------
# Encodings of the sites
# --------------------------------------------------------------------------

# One, two and three micro-ops under the decoder model for the first site,
# then increments of 1, 2 and 4 for the second
  .section .rodata
  .balign 4
  .option push
  .option norvc
variants:
  addi      s1, s1, 1
  mul       s2, s2, s7
  amoadd.w  zero, s7, (s3)
  addi      s8, s8, 1
  addi      s8, s8, 2
  addi      s8, s8, 4
  .option pop

  .data
  .balign 64
counter:
  .word 0
  .balign 64
