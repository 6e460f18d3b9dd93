/* Addresses that cluster kernels use: the cluster window and the control block registers
 * (register map of the registers chapter, offsets inside the control block window).
 * Usable from C and from assembly. */
#ifndef NJ_KERNEL_REGS_H
#define NJ_KERNEL_REGS_H

#define NJ_CLUSTER_BASE 0x10000000
#define NJ_CTRL_BASE (NJ_CLUSTER_BASE + 0x80000)
#define NJ_DMA_BASE (NJ_CLUSTER_BASE + 0x81000)

#define NJ_CTRL_VERSION 0x000
#define NJ_CTRL_NUM_HARTS 0x004
#define NJ_CTRL_FLEN 0x008
#define NJ_CTRL_NUM_STREAMS 0x00C
#define NJ_CTRL_TCDM_BYTES 0x010
#define NJ_CTRL_HART_ID_BASE 0x01C
#define NJ_CTRL_BOOT_ADDR 0x040
#define NJ_CTRL_WAKE 0x044
#define NJ_CTRL_HART_STATUS 0x050
#define NJ_CTRL_EOC 0x080
#define NJ_CTRL_MSIP 0x100
#define NJ_CTRL_MTIME_LO 0x140
#define NJ_CTRL_MTIME_HI 0x144
#define NJ_CTRL_MTIMECMP 0x180
#define NJ_CTRL_BARRIER_MASK 0x200
#define NJ_CTRL_BARRIER 0x208

/* Custom CSRs (ISA chapter). */
#define NJ_CSR_SSR 0x7C0
#define NJ_CSR_FPSTAT 0x7C1
#define NJ_CSR_MEMERR_ADDR 0x7C2
#define NJ_CSR_MEMERR 0x7C3

#endif
