# ==========================================================================
# loop_long.S : a counted loop of 16,000 iterations
# ==========================================================================

  .equ TRIP,   16000
  .equ VISITS, 30

  .text
  .globl main
main:
  li    a1, VISITS
  li    a2, 0

visit:
  li    a0, TRIP
1:
  addi  a0, a0, -1
  bnez  a0, 1b
  addi  a2, a2, 1
  addi  a1, a1, -1
  bnez  a1, visit

  addi  a0, a2, -VISITS
  snez  a0, a0
  ret
