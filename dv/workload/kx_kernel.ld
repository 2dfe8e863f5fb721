/* ==========================================================================
 * kx_kernel.ld : kernel image at the simulator's DRAM base
 * ========================================================================== */

OUTPUT_ARCH(riscv)
ENTRY(_start)

STACK_SIZE = 0x4000;

SECTIONS
{
  . = 0x80000000;

  .text   : { *(.text.start) *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .tohost : { *(.tohost) }
  .data   : { *(.data .data.*) *(.sdata .sdata.*) }

  .bss (NOLOAD) : ALIGN(8)
  {
    _bss_start = .;
    *(.sbss .sbss.*) *(.bss .bss.*) *(COMMON)
    . = ALIGN(8);
    _bss_end = .;
  }

  . = ALIGN(16) + STACK_SIZE;
  _stack_top = .;
}
