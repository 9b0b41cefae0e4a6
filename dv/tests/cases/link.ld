/* Program tests: one RAM region at the simulator's reset vector */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : {
    *(.text.start)
    *(.text .text.*)
  } > ram

  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram

  .data : ALIGN(8) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram

  .bss (NOLOAD) : ALIGN(8) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > ram

  .tohost : ALIGN(64) {
    *(.tohost)
  } > ram

  . = ALIGN(16);
  . += 0x4000;
  __stack_top = .;

  /DISCARD/ : {
    *(.comment .note .note.* .riscv.attributes .eh_frame*)
  }
}
