# ==========================================================================
# kx_tg_crt0.S : start-up and HTIF exit of the predictor kernels
# ==========================================================================

  .section .text.start, "ax", @progbits
  .globl _start
_start:
  la    sp, _stack_top
  la    t0, _bss_start
  la    t1, _bss_end

# Zero bss
1:
  bgeu  t0, t1, 2f
  sd    zero, 0(t0)
  addi  t0, t0, 8
  j     1b

2:
  call  main

# The host reads (code << 1) | 1 in tohost as an exit with that code. It
# polls tohost only now and then, so the core spins on a jump to itself
# until it does, and the stream converter ends the trace at that jump.
  slli  a0, a0, 1
  ori   a0, a0, 1
  la    t0, tohost
  sd    a0, 0(t0)
3:
  j     3b

# --------------------------------------------------------------------------
# Host interface
# --------------------------------------------------------------------------

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
