/* ==========================================================================
 * kx_uc_kernel.ld : cache kernel image at the DRAM base
 * ========================================================================== */

OUTPUT_ARCH(riscv)
ENTRY(_start)

STACK_SIZE = 0x4000;

SECTIONS
{
  . = 0x80000000;

  .text   : { *(.text.start) *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }

  /* Data starts on a line of its own, so that a store to data never
   * invalidates a line of code. */
  . = ALIGN(64);
  .tohost : { *(.tohost) }
  .data   : ALIGN(64) { *(.data .data.*) *(.sdata .sdata.*) }

  .bss (NOLOAD) : ALIGN(64)
  {
    _bss_start = .;
    *(.sbss .sbss.*) *(.bss .bss.*) *(COMMON)
    . = ALIGN(8);
    _bss_end = .;
  }

  . = ALIGN(16) + STACK_SIZE;
  _stack_top = .;
}
