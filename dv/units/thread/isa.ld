OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }
  . = ALIGN(64);
  .data : {
    *(.rodata .rodata.*)
    *(.data .data.*)
    *(.sdata .sdata.*)
  }
  . = ALIGN(64);
  .bss : {
    *(.sbss .sbss.*)
    *(.bss .bss.*)
  }
  . = ALIGN(64);
  _end = .;
}
