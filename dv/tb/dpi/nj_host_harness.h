/* Test-bench side of the host mailbox: starts the host program's thread and hands its
 * accesses to the poller (the SystemVerilog host agent over DPI, or the stand-alone model
 * runner). One request is outstanding at a time. */
#ifndef NJ_HOST_HARNESS_H
#define NJ_HOST_HARNESS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Loads the image and the host shared object and starts the host thread. 0 on success. */
int nj_host_start(const char *so_path, const char *image_path, const char *test_dir,
                  unsigned cfg_sel, uint32_t cluster_base);
/* Non-blocking: 1 and the request when one is pending, else 0. */
int nj_host_poll(int *kind, uint32_t *addr, int *size, uint64_t *wdata);
/* Blocking variant for the stand-alone runner. */
int nj_host_poll_wait(int *kind, uint32_t *addr, int *size, uint64_t *wdata);
/* Beat i of the pending NJ_HOST_WRITE_BURST or NJ_HOST_WRITE_W_OWED request. */
uint64_t nj_host_burst_word(int i);
/* Word i of the pending ndmreset read's block (NJ_NDM_* of nj_host_env.h): read, store. */
uint64_t nj_host_blk_word(int i);
void nj_host_blk_store(int i, uint64_t v);
/* Completes the pending request and wakes the host thread. */
void nj_host_complete(uint64_t rdata, int resp);
/* Failure reasons recorded through env->fail; NULL when none. */
const char *nj_host_fail_reason(void);
/* Joins the host thread after NJ_HOST_DONE was completed. */
void nj_host_join(void);
/* Reference memory hook (the model in the same process); set by the model glue. */
void nj_host_set_ref_read(int (*fn)(uint32_t addr, unsigned size, uint64_t *data));

#ifdef __cplusplus
}
#endif

#endif
