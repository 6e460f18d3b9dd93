/*
 * nj_result_host.h: host program shared by the FP-subsystem tests (dot products, SIMD,
 * FREP and ordering tests). A test's host.c defines its figures and calls nj_result_host().
 *
 * Loads the kernel image, wakes the harts of hart_mask, waits for the EOC interrupt and
 * checks every woken hart's EOC code: it must be 0 (the kernel compares its results with
 * the generator's NumPy or softfloatpy values and returns the number of the first failed
 * check) and equal to the model's code when a model runs in lock step. It then reads the
 * kernel's figures from the array res_perf[] (32-bit words) and prints each as a PERF
 * line: a word, or the ratio of two words times a scale. A figure with lo <= hi is a
 * timing requirement checked on the design only (a stand-alone model run, which sets
 * NJ_MODEL_STANDALONE, has no cycle timing): outside [lo, hi] fails.
 */
#ifndef NJ_RESULT_HOST_H
#define NJ_RESULT_HOST_H

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

typedef struct {
  const char *name;  /* PERF name */
  const char *unit;
  int num;           /* index into res_perf */
  int den;           /* index of the divisor, -1 for none */
  double scale;      /* multiplies the value */
  double lo;         /* requirement on the design: lo <= value <= hi (unchecked if lo > hi) */
  double hi;
} nj_figure_t;

static int nj_result_host(const nj_host_env_t *env, uint32_t hart_mask, uint32_t timeout,
                          const nj_figure_t *figs, unsigned nfigs)
{
  nj_ral_t ral;
  nj_status_t st = nj_ral_dpi_init(&ral);
  nj_t *c;
  char msg[200];
  int failed = 0;
  if (st != NJ_OK || (c = nj_open_ral(&ral, &st)) == NULL) {
    env->fail("cannot open the driver over the DPI back end");
    return 1;
  }
  st = nj_load(c, env->image, env->image_len);
  if (st == NJ_OK) st = nj_perf_clear(c);
  if (st == NJ_OK) st = nj_wake(c, hart_mask);
  if (st == NJ_OK) st = nj_wait_irq(c, NJ_IRQ_EOC, timeout);
  for (unsigned h = 0; st == NJ_OK && h < 8; h++) {
    uint32_t done = 0, code = 0;
    uint64_t ref = 0;
    if (!((hart_mask >> h) & 1u)) continue;
    st = nj_eoc_read(c, h, &done, &code);
    if (st != NJ_OK) break;
    printf("HOST: hart %u EOC done %u code 0x%08x\n", h, done, code);
    if (!done || code != 0) {
      snprintf(msg, sizeof(msg), "hart %u EOC done %u code 0x%x (first failed check)", h,
               done, code);
      env->fail(msg);
      failed = 1;
    }
    if (env->ref_read(env->cluster_base + NJ_CTRL_OFFSET + 0x80u + 4u * h, 4, &ref) == 0 &&
        (uint32_t)(ref & 0x7fffffffu) != code) {
      snprintf(msg, sizeof(msg), "hart %u EOC code 0x%08x, model 0x%08x", h, code,
               (uint32_t)(ref & 0x7fffffffu));
      env->fail(msg);
      failed = 1;
    }
  }
#ifdef NJ_SYM_res_perf
  if (st == NJ_OK && nfigs) {
    uint32_t vals[32] = {0};
    const int design = getenv("NJ_MODEL_STANDALONE") == NULL;
    const uint32_t off = NJ_SYM_res_perf - env->cluster_base;
    for (unsigned i = 0; st == NJ_OK && i < 32; i++) st = nj_read32(c, off + 4u * i, &vals[i]);
    for (unsigned i = 0; st == NJ_OK && i < nfigs; i++) {
      double v = (double)vals[figs[i].num] * figs[i].scale;
      if (figs[i].den >= 0) {
        v = vals[figs[i].den] ? v / (double)vals[figs[i].den] : 0.0;
      }
      env->perf(figs[i].name, v, figs[i].unit);
      if (design && figs[i].lo <= figs[i].hi && !(v >= figs[i].lo && v <= figs[i].hi)) {
        snprintf(msg, sizeof(msg), "%s = %g outside the required [%g, %g]", figs[i].name, v,
                 figs[i].lo, figs[i].hi);
        env->fail(msg);
        failed = 1;
      }
    }
  }
#else
  (void)figs;
  (void)nfigs;
#endif
  if (st != NJ_OK) {
    snprintf(msg, sizeof(msg), "driver: %s", nj_strerror(st));
    env->fail(msg);
    failed = 1;
  }
  nj_close(c);
  return failed;
}

#endif
