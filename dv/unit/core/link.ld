/* Memory layout of the core bench programs: code and external data on the external path
   (fetch model and external port), TCDM data at the cluster base, tohost at a fixed
   external address the bench watches. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY {
  code (rx)  : ORIGIN = 0x80000000, LENGTH = 256K
  ext (rw)   : ORIGIN = 0x80040000, LENGTH = 252K
  host (rw)  : ORIGIN = 0x8007F000, LENGTH = 4K
  tcdm (rw)  : ORIGIN = 0x10000000, LENGTH = 127K
}
SECTIONS {
  .text : { *(.text.init) *(.text*) *(.rodata*) } > code
  .extdata : { *(.extdata*) } > ext
  .tohost : { *(.tohost) } > host
  .data : { *(.data*) *(.sdata*) *(.bss*) *(.sbss*) } > tcdm
}
