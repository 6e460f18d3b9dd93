/* Linker script of dbg_halt_frep_body_trap: the kernels' script (dv/sw/link.ld) plus code
 * in external memory behind the narrow master: .ext.text at 0x8000_0000 (at most 16 KiB;
 * the kernel places its rounds at fixed offsets: each frep body starts a 4 KiB page, as
 * checked below). The runner loads the
 * .ext* sections into the narrow master's memory agent and the model.
 *
 * From the kernels' script: code, data, per-hart stacks and the trap record all resident in
 * TCDM at Cfg.ClusterBase. The TCDM size comes from the command line
 * (-Wl,--defsym=__tcdm_size=<bytes>) so that one script serves every configuration.
 * Per-hart stacks of __stack_size bytes sit at the top of the TCDM, hart 0 highest.
 *
 * .bss is part of the loaded image (zero bytes in the file), and the image ends on an
 * 8-byte boundary for the host's 64-bit image load. */
OUTPUT_ARCH("riscv")
ENTRY(_start)

__cluster_base = 0x10000000;
__stack_size = DEFINED(__stack_size) ? __stack_size : 0x400;
__max_harts = 8;

MEMORY
{
  TCDM (rwx) : ORIGIN = 0x10000000, LENGTH = 512K
  EXT (rwx) : ORIGIN = 0x80000000, LENGTH = 64K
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
  .ext.text 0x80000000 : { *(.ext.text .ext.text.*) } > EXT
  ASSERT(SIZEOF(.ext.text) <= 0x4000, "external code larger than 16 KiB")
  ASSERT(bt_body0 == 0x80001000 && bt_body1 == 0x80002000 && bt_body2 == 0x80003000,
         "an frep body does not start a page")
  __tcdm_end = __cluster_base + __tcdm_size;
  __stack_top = __tcdm_end;
  ASSERT(__bss_end <= __tcdm_end - __max_harts * __stack_size,
         "kernel image and stacks do not fit in the TCDM")
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
