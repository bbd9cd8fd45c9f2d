/* Rakvere-SMT test program layout */

OUTPUT_ARCH(riscv)
ENTRY(_start)

RKS_BASE = DEFINED(RKS_BASE) ? RKS_BASE : 0x80000000;
RKS_SIZE = 0x100000;

MEMORY
{
  ram (rwx) : ORIGIN = RKS_BASE, LENGTH = 0x100000
}

PHDRS
{
  text PT_LOAD;
  data PT_LOAD;
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > ram :text

  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram :text

  .data : ALIGN(64) {
    *(.data .data.* .sdata .sdata.*)
  } > ram :data

  .bss (NOLOAD) : ALIGN(8) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    __bss_end = .;
  } > ram :data

  /* Keep the cold region apart so the LSU model can make every load in it miss */
  .cold (NOLOAD) : ALIGN(4096) {
    __cold_start = .;
    *(.cold .cold.*)
    . = ALIGN(64);
    __cold_end = .;
  } > ram :data

  .tohost : ALIGN(64) {
    *(.tohost)
  } > ram :data

  __stack_top = ORIGIN(ram) + LENGTH(ram) - 64;
}
