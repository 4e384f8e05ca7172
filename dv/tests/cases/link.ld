/*
 * Linker script for the directed test programs. RAM starts at 0x8000_0000,
 * the core's boot address and the RAM base of the QEMU virt machine. The
 * programs use the first 256 KiB; the stack (at least 8 KiB) grows down from
 * the top of that window. .bss is not in the hex image: crt0.S clears it.
 */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  RAM (rwx) : ORIGIN = 0x80000000, LENGTH = 256K
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > RAM

  .rodata : ALIGN(16) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > RAM

  .data : ALIGN(16) {
    *(.data .data.* .sdata .sdata.*)
  } > RAM

  .bss (NOLOAD) : ALIGN(16) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > RAM

  __stack_top = ORIGIN(RAM) + LENGTH(RAM);
  ASSERT(__bss_end + 8192 <= __stack_top, "program leaves less than 8 KiB of stack")

  /DISCARD/ : {
    *(.comment)
    *(.eh_frame .eh_frame_hdr)
  }
}
