OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

SECTIONS
{
  .text : { *(.text.start) *(.text*) } > ram
  .rodata : { *(.rodata*) *(.srodata*) } > ram
  .data : { *(.data*) *(.sdata*) } > ram
  .bss (NOLOAD) : { *(.bss*) *(.sbss*) *(COMMON) } > ram
  . = ALIGN(16);
  . += 0x10000;
  stack_top = .;
}
