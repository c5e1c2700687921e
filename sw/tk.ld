OUTPUT_ARCH(riscv)
ENTRY(_start)

PHDRS
{
  text PT_LOAD FLAGS(5);
  data PT_LOAD FLAGS(6);
}

SECTIONS
{
  . = 0x10000;

  .text : {
    KEEP(*(.text.start))
    *(.text .text.*)
  } :text

  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  } :text

  . = ALIGN(4096);
  .data : {
    *(.data .data.*)
    . = ALIGN(8);
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } :data

  .bss (NOLOAD) : {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } :data

  /DISCARD/ : {
    *(.comment .eh_frame .eh_frame_hdr .note.*)
  }
}
