/*
 * nj_ral.h: register-access layer of the Nightjar-CC host driver.
 *
 * The driver (nj_driver.h) never touches the bus itself: every access goes through an
 * nj_ral_t, a table of functions plus an opaque context pointer that the back end owns.
 * Two back ends exist:
 *   - memory-mapped (nj_ral_mmio.c): volatile pointer accesses at the cluster's base address,
 *     interrupts by polling IRQ_STATUS;
 *   - DPI (written by the verification team): forwards each call to the testbench's host AXI
 *     agent and waits on the interrupt pins.
 *
 * Contract for a back end (all functions are mandatory, none may be NULL):
 *   - Offsets are byte offsets inside the 1 MiB cluster window (0x0_0000 to 0xF_FFFF); the
 *     back end adds the cluster base address. The driver checks ranges and alignment before
 *     it calls the back end, so a back end may assume them.
 *   - read32/write32: one 32-bit access at a 4-byte aligned offset, issued exactly once and in
 *     program order (registers have side effects). On the AXI slave: a single-beat burst of
 *     size 2 (4 bytes), with WSTRB on the lanes of the offset (offset bit 2 selects the upper
 *     half of the 64-bit bus).
 *   - read_block/write_block: len bytes at any offset (TCDM contents, never registers); the
 *     back end may use any access sizes and bursts that cover exactly those bytes.
 *   - write_burst: len bytes of TCDM contents at an 8-byte aligned offset, len a multiple of
 *     8 (the driver's image load). On the AXI slave: INCR bursts of 64-bit beats (size 3,
 *     full strobes), at most 256 beats each and none crossing a 4 KiB boundary; the
 *     memory-mapped back end writes 64-bit words in a loop.
 *   - wait_irq(line, timeout): return NJ_OK once the host interrupt `line` is pending, or
 *     NJ_ERR_TIMEOUT after `timeout` steps. A step is one poll of IRQ_STATUS for the MMIO back
 *     end and one cluster clock cycle for the DPI back end. timeout 0 checks once without
 *     waiting; NJ_WAIT_FOREVER never times out. "Pending" is IRQ_STATUS bit `line` (which is
 *     also the level of the pin irq_<line>_o, because the driver enables the line in
 *     IRQ_ENABLE before it waits). wait_irq does not clear anything.
 *   - Return NJ_OK, or NJ_ERR_BUS when the bus answered with an error (AXI SLVERR/DECERR),
 *     or NJ_ERR_TIMEOUT (wait_irq only). A failed read leaves *value / dst unspecified.
 *   - qchannel(op, timeout) (optional, may be NULL: the driver then returns
 *     NJ_ERR_NOT_SUPPORTED): drives the cluster's AMBA Q-channel as the SoC's Q-channel
 *     controller would. NJ_QCH_QUIESCE, from RUN: lower QREQn and wait for QACCEPTn low
 *     (return NJ_OK, the cluster is STOPPED) or QDENY high (raise QREQn, wait for QDENY low,
 *     return NJ_ERR_BUSY, the cluster runs). NJ_QCH_RESUME, from STOPPED: raise QREQn and
 *     wait for QACCEPTn high (NJ_OK); in RUN it returns NJ_OK at once. `timeout` counts
 *     cluster clock cycles (NJ_WAIT_FOREVER: no limit); NJ_ERR_TIMEOUT when it passes.
 *     The testbench's DPI back end drives its Q-channel driver; an SoC supplies the hook of
 *     the memory-mapped back end with nj_ral_mmio_set_qchannel().
 */
#ifndef NJ_RAL_H
#define NJ_RAL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Status codes of the driver and of the back ends. */
typedef enum {
    NJ_OK = 0,
    NJ_ERR_ARG = -1,           /* bad argument: NULL pointer, misaligned or out-of-window offset,
                                  unknown interrupt line, malformed image */
    NJ_ERR_IMAGE_RANGE = -2,   /* an image section lies (partly) outside the implemented TCDM */
    NJ_ERR_EMPTY_MASK = -3,    /* a hart mask with no bit set */
    NJ_ERR_NO_SUCH_HART = -4,  /* a hart mask naming a hart index >= the cluster's NUM_HARTS */
    NJ_ERR_TIMEOUT = -5,       /* wait_irq timed out */
    NJ_ERR_NOT_SUPPORTED = -6, /* the function is not implemented by this cluster release */
    NJ_ERR_BUS = -7,           /* the bus answered an access with an error response */
    NJ_ERR_VERSION = -8,       /* the control block's VERSION is not one this driver knows */
    NJ_ERR_BUSY = -9           /* the cluster denied a quiesce request (Q-channel QDENY) */
} nj_status_t;

/* Q-channel operations of the qchannel hook. */
typedef enum {
    NJ_QCH_QUIESCE = 0, /* request the quiesce (QREQn low) */
    NJ_QCH_RESUME = 1   /* end the stopped state (QREQn high) */
} nj_qch_op_t;

/* Q-channel hook: see qchannel in the back-end contract above. */
typedef nj_status_t (*nj_qch_hook_t)(void *arg, nj_qch_op_t op, uint64_t timeout);

/* Host interrupt lines: bit positions in IRQ_STATUS, IRQ_ENABLE and IRQ_CLEAR. */
typedef enum {
    NJ_IRQ_EOC = 0, /* every woken hart has written its EOC register */
    NJ_IRQ_DMA = 1, /* a DMA transfer completed */
    NJ_IRQ_ERR = 2  /* uncorrectable ECC error or failed DMA transfer */
} nj_irq_t;

#define NJ_NUM_IRQS 3u

/* wait_irq timeout meaning "no limit". */
#define NJ_WAIT_FOREVER UINT64_MAX

/* One register-access back end. `ctx` is passed unchanged as the first argument of every
 * function; the back end owns what it points to. */
typedef struct nj_ral {
    void *ctx;
    nj_status_t (*read32)(void *ctx, uint32_t offset, uint32_t *value);
    nj_status_t (*write32)(void *ctx, uint32_t offset, uint32_t value);
    nj_status_t (*read_block)(void *ctx, uint32_t offset, void *dst, size_t len);
    nj_status_t (*write_block)(void *ctx, uint32_t offset, const void *src, size_t len);
    nj_status_t (*wait_irq)(void *ctx, nj_irq_t line, uint64_t timeout);
    nj_status_t (*qchannel)(void *ctx, nj_qch_op_t op, uint64_t timeout); /* may be NULL */
    nj_status_t (*write_burst)(void *ctx, uint32_t offset, const void *src, size_t len);
} nj_ral_t;

/* Memory-mapped back end (nj_ral_mmio.c). */
typedef struct {
    uintptr_t base;         /* byte address of the cluster window (NJ_BASE, Cfg.ClusterBase) */
    nj_qch_hook_t qch_hook; /* the SoC's Q-channel controller, NULL when none */
    void *qch_arg;          /* passed to qch_hook */
} nj_ral_mmio_ctx_t;

/* Fills `ral` with the memory-mapped back end using `ctx`, which must outlive `ral`; no
 * Q-channel hook. Returns NJ_ERR_ARG for NULL pointers or a base not aligned to 1 MiB. */
nj_status_t nj_ral_mmio_init(nj_ral_t *ral, nj_ral_mmio_ctx_t *ctx, uintptr_t base);

/* Installs the SoC's Q-channel hook (NULL removes it) in a context set up by
 * nj_ral_mmio_init. Returns NJ_ERR_ARG for a NULL context. */
nj_status_t nj_ral_mmio_set_qchannel(nj_ral_mmio_ctx_t *ctx, nj_qch_hook_t hook, void *arg);

#ifdef __cplusplus
}
#endif

#endif /* NJ_RAL_H */
