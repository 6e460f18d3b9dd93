/* Linker script of qch_ndmreset_open: the kernels' script (dv/sw/link.ld) plus the SoC memory's
 * words behind the narrow master: .ext.data at 0x3000_0000 (outside the cluster). The
 * runner loads the .ext* sections into the narrow master's memory model and the model.
 *
 * From the kernels' script: code, data, per-hart stacks and the trap record all resident in
 * TCDM at Cfg.ClusterBase. The TCDM size comes from the command line
 * (-Wl,--defsym=__tcdm_size=<bytes>) so that one script serves every configuration.
 * Per-hart stacks of __stack_size bytes sit at the top of the TCDM, hart 0 highest.
 *
 * .bss is part of the loaded image (zero bytes in the file), and the image ends on an
 * 8-byte boundary for the host's 64-bit image load. The stacks are not loaded: the TCDM
 * holds zero with valid check bits after its initialization. */
OUTPUT_ARCH("riscv")
ENTRY(_start)

__cluster_base = 0x10000000;
__stack_size = DEFINED(__stack_size) ? __stack_size : 0x400;
__max_harts = 8;

MEMORY
{
  TCDM (rwx) : ORIGIN = 0x10000000, LENGTH = 512K
  EXT (rw) : ORIGIN = 0x30000000, LENGTH = 4K
}

SECTIONS
{
  . = __cluster_base;
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > TCDM
  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > TCDM
  .data : ALIGN(8) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > TCDM
  .tohost : ALIGN(64) {
    *(.tohost)
  } > TCDM
  .bss : ALIGN(8) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
    /* One zero word so that the section holds contents and is part of the image. */
    QUAD(0)
  } > TCDM
  /* End of the loaded image: the host loads [__cluster_base, __image_end). */
  __image_end = .;
  __tcdm_end = __cluster_base + __tcdm_size;
  __stack_top = __tcdm_end;
  ASSERT(__bss_end <= __tcdm_end - __max_harts * __stack_size,
         "kernel image and stacks do not fit in the TCDM")
  .ext.data 0x30000000 : { *(.ext.data .ext.data.*) } > EXT
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
