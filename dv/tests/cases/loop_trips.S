# ==========================================================================
# loop_trips.S : counted loops with trip counts from 3 to 1,000
# ==========================================================================

  .equ PASSES, 100

# Inner loop of \trip iterations, entered \visits times
  .macro counted trip, visits, count, outer
  li    \outer, \visits
1:
  li    \count, \trip
2:
  addi  \count, \count, -1
  add   a5, a5, \count
  bnez  \count, 2b
  addi  \outer, \outer, -1
  bnez  \outer, 1b
  .endm

  .text
  .globl main
main:
  li    a5, 0
  li    a4, PASSES

pass:
  counted 3,    40, a0, a1
  counted 5,    30, t0, t1
  counted 9,    20, a2, a3
  counted 16,   16, t2, t3
  counted 100,  4,  a6, a7
  counted 1000, 2,  t4, t5
  addi  a4, a4, -1
  bnez  a4, pass

# Every pass adds the same sum of counts
  li    t0, PASSES * (40 * 3 + 30 * 10 + 20 * 36 + 16 * 120 + 4 * 4950 + 2 * 499500)
  sub   a0, a5, t0
  snez  a0, a0
  ret
