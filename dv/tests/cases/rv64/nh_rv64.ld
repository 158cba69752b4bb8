/* Test program layout. NH_BASE is the thread slot base, set with --defsym. */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = NH_BASE;
  .text : {
    *(.text.start)
    *(.text .text.*)
    . = ALIGN(8);
  }
  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
    . = ALIGN(8);
  }

  /* Spike harness, never reached by the testbench */
  . = NH_BASE + 0x1F000;
  .spike : {
    *(.spike)
    . = ALIGN(8);
  }
  .tohost ALIGN(64) : {
    *(.tohost)
    . = ALIGN(8);
  }

  . = NH_BASE + 0x20000;
  .data : {
    *(.data .data.* .sdata .sdata.*)
    . = ALIGN(8);
  }
  .bss : {
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(8);
  }
  _end = .;
  _stack_top = NH_BASE + 0x40000;

  /DISCARD/ : {
    *(.comment .note .note.* .riscv.attributes)
  }
}
