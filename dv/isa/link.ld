/* Bare-metal layout of the cross-check program */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }

  /* The probe page is mapped for S and U mode by every case */
  . = 0x80001000;
  .probe : { *(.probe) }
  ASSERT(. <= 0x80002000, "probe routines overflow their page")

  . = 0x80002000;
  .text : { *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }

  . = ALIGN(64);
  .tohost : { *(.tohost) }

  . = ALIGN(16) + 0x4000;
  stack_top = .;

  /* The page-table pool starts here */
  ASSERT(. <= 0x80100000, "program overlaps the page-table pool")
}
