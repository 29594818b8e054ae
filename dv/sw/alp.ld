OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  local (rwx) : ORIGIN = 0x80000000, LENGTH = 2M
}

SECTIONS
{
  .text.init 0x80000000 : { KEEP(*(.text.init)) } > local
  ASSERT(SIZEOF(.text.init) <= 0x100, "entry code overruns the results block")

  .results 0x80000100 : {
    alp_results = .;
    . += 0x100;
  } > local

  .text : {
    __rt_start = .;
    *(.text.alp_rt .text.alp_rt.*)
    . = ALIGN(64);
    __rt_end = .;
    *(.text.unlikely .text.unlikely.*)
    *(.text .text.*)
  } > local

  .rodata : ALIGN(64) { *(.rodata .rodata.* .srodata .srodata.*) } > local

  .data : ALIGN(64) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
    . = ALIGN(64);
  } > local

  .alp_regions : ALIGN(8) {
    __alp_regions_start = .;
    KEEP(*(.alp_regions))
    __alp_regions_end = .;
  } > local


  .bss (NOLOAD) : ALIGN(64) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(64);
    __bss_end = .;
  } > local

  .alp_stack (NOLOAD) : ALIGN(64) {
    alp_trap_stack = .;
    . += 64 * 32;
    alp_trap_stack_top = .;
    . = ALIGN(1024);
    . += ALP_STACKS * 1024;
    __stack_top = .;
  } > local

  __image_end = ALIGN(64);

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note .note.*) *(.eh_frame) }
}
