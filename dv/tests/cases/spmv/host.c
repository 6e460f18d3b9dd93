/*
 * Host program of spmv: loads the image, wakes every hart, waits for EOC and checks y
 * against the exact fused results from softfloatpy (bit for bit), NumPy's references
 * within the per-row bounds of gen.py, and the model's memory (bit for bit, when a model
 * runs). Prints PERF spmv_loop_cycles (hart 0's mcycle count of the window between the
 * barriers around the loop) and PERF spmv_fpu_utilization: the FPU-busy counters of all
 * harts over harts x loop cycles, as gemm does, and each hart's L0 misses. The target at
 * edge_main is 0.75 (a design run below it fails); at sensor_node the figure is printed
 * only.
 */
#include "../../../sw/nj_kernel_host.h"
#include "expected.h"

#define SPMV_TARGET_EDGE_MAIN 0.75

static double got[SPMV_ROWS];
static uint8_t raw[SPMV_ROWS * SPMV_ESIZE];

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  const uint32_t mask = (1u << SPMV_HARTS) - 1u;
  const int design = getenv("NJ_MODEL_STANDALONE") == NULL;
  unsigned exact_bad = 0;
  double util;
  nj_perf_t p;
  if (nj_kh_run(&k, env, mask)) return nj_kh_close(&k);
  if (nj_kh_read_raw(&k, NJ_SYM_spmv_y, sizeof(raw), raw)) return nj_kh_close(&k);
  nj_kh_elems(raw, SPMV_ROWS, SPMV_ESIZE, got);
  for (unsigned i = 0; i < SPMV_ROWS; i++) {
    if (!(got[i] == spmv_fused[i] && signbit(got[i]) == signbit(spmv_fused[i])) &&
        exact_bad++ == 0) {
      snprintf(k.msg, sizeof(k.msg), "y[%u] = %.17g, fused reference %.17g", i, got[i],
               spmv_fused[i]);
      nj_kh_fail(&k, k.msg);
    }
  }
  printf("HOST: spmv: %u of %u rows differ from the fused reference\n", exact_bad, SPMV_ROWS);
  nj_kh_check_tol(&k, "y", got, spmv_ref, spmv_tol, SPMV_ROWS);
  nj_kh_check_model(&k, "y", NJ_SYM_spmv_y, raw, sizeof(raw));
  util = nj_kh_perf(&k, "spmv", mask, nj_kh_read_u32(&k, NJ_SYM_spmv_loop_cycles));
  if (nj_perf_read(k.c, &p) == NJ_OK) {
    for (unsigned h = 0; h < SPMV_HARTS; h++) {
      printf("HOST: hart %u: L0 misses %llu\n", h, (unsigned long long)p.core[h].l0_miss);
    }
  }
  if (env->cfg_sel == 0) {
    env->perf("spmv_fpu_utilization_target", SPMV_TARGET_EDGE_MAIN, "");
    printf("HOST: spmv: aggregate FPU utilization %.4f, target %.2f: %s\n", util,
           SPMV_TARGET_EDGE_MAIN, util >= SPMV_TARGET_EDGE_MAIN ? "met" : "MISSED");
    if (design && util < SPMV_TARGET_EDGE_MAIN) {
      snprintf(k.msg, sizeof(k.msg), "aggregate FPU utilization %.4f, target %.2f", util,
               SPMV_TARGET_EDGE_MAIN);
      nj_kh_fail(&k, k.msg);
    }
  }
  return nj_kh_close(&k);
}
