/* ============================================================================
 * link.ld : bare-metal layout of one thread's program
 * ============================================================================ */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 4M
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > ram

  .rodata : ALIGN(16) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram

  .data : ALIGN(16) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram

  .bss : ALIGN(16) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(16);
    __bss_end = .;
  } > ram

  .tohost : ALIGN(64) {
    *(.tohost)
  } > ram

  .stack (NOLOAD) : ALIGN(16) {
    . += 64K;
    __stack_top = .;
  } > ram

  /DISCARD/ : {
    *(.comment .note .note.* .riscv.attributes .eh_frame .eh_frame_hdr)
  }
}
