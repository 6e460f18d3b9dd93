/* Common definitions of the core bench programs (assembly, preprocessed by gcc).
   A program defines `main`; crt.S clears every register, installs a trap handler that
   fails the test, and calls main. PASS and FAIL store to tohost: 1 is a pass,
   (n << 1) | 1 reports failure n. */
#ifndef NJ_CORE_TB_H
#define NJ_CORE_TB_H

/* The TCDM size and FLEN of the configuration (gen.py passes them; edge_main otherwise). */
#ifndef NJ_TCDM_BYTES
#define NJ_TCDM_BYTES 0x20000
#endif
#ifndef NJ_FLEN
#define NJ_FLEN 64
#endif

#define TCDM_BASE   0x10000000
#define TCDM_END    (TCDM_BASE + NJ_TCDM_BYTES)
/* The bench's TCDM error words: the top 1 KiB of the TCDM. */
#define TCDM_ERR    (TCDM_END - 0x400)
#define STACK_TOP   (TCDM_END - 0x1000)
#if NJ_FLEN == 64
#define MISA_VALUE  0x40801129
#else
#define MISA_VALUE  0x40801121
#endif
#define PERIPH_BASE 0x10080000
#define BENCH_BASE  0x10081F00
#define EXT_DATA    0x80040000
#define EXT_ERR     0xE0000000
#define IMEM_ERR    0x80080000
#define TOHOST      0x8007F000

/* Bench control registers (interrupt levels). */
#define BENCH_IRQ_SET     0x00
#define BENCH_IRQ_CLR     0x04
#define BENCH_IRQ_DELAY   0x08
#define BENCH_IRQ_ARM     0x0C
#define BENCH_IRQ_ARM_OFS 0x10
#define BENCH_FPIDLE_IRQ  0x14

#define CSR_NJ_SSR        0x7C0
#define CSR_NJ_FPSTAT     0x7C1
#define CSR_NJ_MEMERR_ADDR 0x7C2
#define CSR_NJ_MEMERR     0x7C3

#define PASS            \
  li t6, TOHOST;        \
  li t5, 1;             \
  sw t5, 0(t6);         \
1: j 1b

#define FAIL(n)         \
  li t6, TOHOST;        \
  li t5, ((n) << 1) | 1; \
  sw t5, 0(t6);         \
1: j 1b

/* Fails with code n unless register r holds value v (uses t4). */
#define CHECK(r, v, n)  \
  li t4, v;             \
  beq r, t4, 8f;        \
  FAIL(n);              \
8:

/* Writes value v to bench register off (uses t3, t4). */
#define BENCH_WR(off, v) \
  li t3, BENCH_BASE;     \
  li t4, v;              \
  sw t4, off(t3)

#endif
