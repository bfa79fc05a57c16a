OUTPUT_ARCH("riscv")
ENTRY(_start)

PHDRS
{
  image PT_LOAD FLAGS(7);
}

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  } :image
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } :image
  . = ALIGN(64);
  .data : {
    *(.data .data.* .sdata .sdata.*)
  } :image
  .bss : {
    *(.bss .bss.* .sbss .sbss.* COMMON)
  } :image
  _end = .;
}
