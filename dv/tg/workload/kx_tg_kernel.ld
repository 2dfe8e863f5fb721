/* ==========================================================================
 * kx_tg_kernel.ld : predictor kernel image at the DRAM base
 * ========================================================================== */

OUTPUT_ARCH(riscv)
ENTRY(_start)

STACK_SIZE = 0x4000;

SECTIONS
{
  . = 0x80000000;

  /* Code alone in the first segment, so that the stream converter can
   * decode every instruction of it for the static branch map. */
  .text   : { *(.text.start) *(.text .text.*) }

  . = ALIGN(64);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .tohost : ALIGN(64) { *(.tohost) }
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
