/*
 * nj_driver.h: host driver of the Nightjar-CC cluster.
 *
 *   nj_t *c = nj_open(NJ_BASE);             // memory-mapped back end at the cluster base
 *   nj_load(c, img, len);                   // program and data image into TCDM
 *   nj_wake(c, 0xff);                       // start harts 0-7 at BOOT_ADDR
 *   nj_wait_irq(c, NJ_IRQ_EOC, NJ_WAIT_FOREVER);
 *   nj_perf_read(c, &p);                    // snapshot of every performance counter
 *   nj_close(c);
 *
 * Every function returns an nj_status_t (nj_ral.h); argument checks happen before any bus
 * access, so a call that fails a check has no effect on the cluster. The testbench opens the
 * driver over its DPI back end with nj_open_ral(). See the driver chapter of the
 * documentation for the image format and the exact accesses each function makes.
 */
#ifndef NJ_DRIVER_H
#define NJ_DRIVER_H

#include <stddef.h>
#include <stdint.h>

#include "nj_ral.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Offsets inside the 1 MiB cluster window. */
#define NJ_WINDOW_BYTES 0x100000u
#define NJ_TCDM_OFFSET 0x00000u
#define NJ_CTRL_OFFSET 0x80000u
#define NJ_DMA_OFFSET 0x81000u

/* Harts the register map has room for. */
#define NJ_MAX_HARTS 8u

/* Image format (all fields little-endian 32-bit words):
 *   header:  magic NJ_IMAGE_MAGIC, section count
 *   section: TCDM byte offset, byte length, then `length` bytes of contents padded with zero
 *            bytes to a multiple of 4
 * Sections follow each other directly; the image ends after the last section. */
#define NJ_IMAGE_MAGIC 0x31494a4eu /* "NJI1" */

typedef struct nj nj_t;

/* Performance counters at one snapshot (PERF_CORE and PERF_CLUSTER). Entries of harts
 * >= num_harts are zero. */
typedef struct {
    uint32_t num_harts;
    struct {
        uint64_t cycles;
        uint64_t instret;
        uint64_t fpu_busy;
        uint64_t stream_stall;
        uint64_t bank_conflict;
        uint64_t l0_miss;
        uint64_t offload_stall;
        uint64_t gated;
    } core[NJ_MAX_HARTS];
    uint64_t dma_rd_beats;
    uint64_t dma_wr_beats;
    uint64_t dma_busy;
    uint64_t ecc_corr;
    uint64_t ecc_uncorr;
    uint64_t qch_deny;
    uint64_t l1_miss;
} nj_perf_t;

/* Opens the cluster at byte address `base` with the memory-mapped back end. Reads VERSION,
 * NUM_HARTS and TCDM_BYTES. Returns NULL when allocation fails, `base` is not 1 MiB aligned,
 * or VERSION is not 1.x. */
nj_t *nj_open(uintptr_t base);

/* Opens the cluster through any back end; `ral` is copied. `status` (may be NULL) receives
 * the reason when NULL is returned. */
nj_t *nj_open_ral(const nj_ral_t *ral, nj_status_t *status);

/* Releases the handle; NULL is accepted. */
void nj_close(nj_t *c);

/* Harts and TCDM size read at open time (0 for a NULL handle). */
uint32_t nj_num_harts(const nj_t *c);
uint32_t nj_tcdm_bytes(const nj_t *c);

/* Loads an image (format above) into TCDM. Every section is checked first: NJ_ERR_ARG for a
 * NULL pointer, a bad magic or a section running past `len`; NJ_ERR_IMAGE_RANGE for a
 * section outside [0, TCDM_BYTES). Nothing is written unless every section passes. */
nj_status_t nj_load(nj_t *c, const void *img, size_t len);

/* Writes `len` bytes at TCDM byte offset `tcdm_offset` (NJ_ERR_IMAGE_RANGE outside TCDM). */
nj_status_t nj_load_at(nj_t *c, uint32_t tcdm_offset, const void *data, size_t len);

/* Writes WAKE: parked harts in `mask` start at BOOT_ADDR, running ones get their wake
 * interrupt. NJ_ERR_EMPTY_MASK for 0, NJ_ERR_NO_SUCH_HART for a bit >= NUM_HARTS. */
nj_status_t nj_wake(nj_t *c, uint32_t mask);

/* Sets BOOT_ADDR (a byte address, 4-byte aligned; NJ_ERR_ARG otherwise). */
nj_status_t nj_set_boot_addr(nj_t *c, uint32_t addr);

/* Enables host interrupt `irq` in IRQ_ENABLE, waits until it is pending (see wait_irq in
 * nj_ral.h for `timeout`), then clears it in IRQ_CLEAR. An event that happened before the
 * call is pending already and returns at once. NJ_ERR_ARG for an unknown line. */
nj_status_t nj_wait_irq(nj_t *c, nj_irq_t irq, uint64_t timeout);

/* Reads hart `hart`'s EOC register: *done is 1 after the hart wrote it, *code its code. */
nj_status_t nj_eoc_read(nj_t *c, uint32_t hart, uint32_t *done, uint32_t *code);

/* Takes a snapshot (PERF_CTRL.snapshot, keeping PERF_CTRL.enable) and reads every counter. */
nj_status_t nj_perf_read(nj_t *c, nj_perf_t *p);

/* Zeroes every live counter (PERF_CTRL.clear, keeping PERF_CTRL.enable). */
nj_status_t nj_perf_clear(nj_t *c);

/* One 32-bit access at a 4-byte aligned offset inside the cluster window. */
nj_status_t nj_read32(nj_t *c, uint32_t offset, uint32_t *value);
nj_status_t nj_write32(nj_t *c, uint32_t offset, uint32_t value);

/* Block accesses of `len` bytes inside the cluster window (memory, not registers). */
nj_status_t nj_read_block(nj_t *c, uint32_t offset, void *dst, size_t len);
nj_status_t nj_write_block(nj_t *c, uint32_t offset, const void *src, size_t len);

/* Q-channel quiesce before the SoC gates the cluster clock, through the back end's qchannel
 * hook (nj_ral.h; nj_power.c). NJ_OK: accepted, the cluster is stopped until
 * nj_unquiesce; NJ_ERR_BUSY: denied (work in flight or a new request), the cluster runs;
 * NJ_ERR_NOT_SUPPORTED: the back end has no Q-channel hook. */
nj_status_t nj_quiesce(nj_t *c);

/* Ends the stopped state of an accepted nj_quiesce (NJ_OK at once if not stopped). */
nj_status_t nj_unquiesce(nj_t *c);

/* Short English text of a status code. */
const char *nj_strerror(nj_status_t status);

#ifdef __cplusplus
}
#endif

#endif /* NJ_DRIVER_H */
