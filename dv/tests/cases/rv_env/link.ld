/* Linker script of the riscv-tests ISA suite on the cluster: the whole test resident in
 * TCDM from Cfg.ClusterBase (BOOT_ADDR), .text.init first. The loaded image runs from the
 * base to __image_end and includes .tohost, .data and .bss (zero bytes), so the host's
 * 64-bit image load writes every word the test stores to (the TCDM's SECDED words start
 * from random contents; a partial store into a word never written whole is dropped). The
 * image is padded to 64 bytes: an instruction cache refill reads a whole line, and a line
 * holding a word that was never written answers with an error, which faults every
 * instruction of that line (a test whose code ends the image would fault on its last
 * instructions). */
OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  TCDM (rwx) : ORIGIN = 0x10000000, LENGTH = 32K
}

SECTIONS
{
  . = 0x10000000;
  .text.init : { *(.text.init) } > TCDM
  .tohost : ALIGN(64) { *(.tohost) } > TCDM
  .text : ALIGN(64) { *(.text) } > TCDM
  .data : ALIGN(64) { *(.data) *(.sdata) } > TCDM
  .bss : ALIGN(8) {
    *(.sbss) *(.bss)
    . = ALIGN(8);
    /* One zero word so that the section holds contents and is part of the image. */
    QUAD(0)
    . = ALIGN(64);
  } > TCDM
  __image_end = .;
  _end = .;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
