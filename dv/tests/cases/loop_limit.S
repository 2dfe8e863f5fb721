# ==========================================================================
# loop_limit.S : trip counts at and past the 16,383 count limit
# ==========================================================================

# A loop started at N takes its backward branch N - 1 times, so the first
# loop has a trip of 16,383 and the second one of 16,384.
  .equ AT_LIMIT,   16384
  .equ PAST_LIMIT, 16385
  .equ VISITS,     30

  .text
  .globl main
main:
  li    a1, VISITS
  li    a2, 0
  li    a3, 0

visit:
  li    a0, AT_LIMIT
1:
  addi  a0, a0, -1
  addi  a2, a2, 1
  bnez  a0, 1b

  li    a0, PAST_LIMIT
2:
  addi  a0, a0, -1
  addi  a3, a3, 1
  bnez  a0, 2b

  addi  a1, a1, -1
  bnez  a1, visit

# Both loops ran their full count on every visit
  li    t0, VISITS * AT_LIMIT
  sub   t0, a2, t0
  li    t1, VISITS * PAST_LIMIT
  sub   t1, a3, t1
  or    a0, t0, t1
  snez  a0, a0
  ret
