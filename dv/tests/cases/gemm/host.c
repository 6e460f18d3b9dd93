/*
 * Host program of gemm: loads the image, wakes every hart, waits for EOC and checks T = A B
 * and C = A2 T against NumPy's references within the bounds derived in gen.py and against
 * the model's memory (bit for bit). Prints PERF gemm_loop_cycles (hart 0's mcycle between the
 * barrier before phase 1 and the barrier after phase 2) and PERF gemm_fpu_utilization: the
 * FPU-busy counters of all harts (nj_perf_read) over harts x loop cycles. The target at
 * edge_main is 85 %.
 */
#include "../../../sw/nj_kernel_host.h"
#include "expected.h"

static double got[GEMM_N * GEMM_N];
static uint8_t raw_t[GEMM_N * GEMM_N * GEMM_ESIZE];
static uint8_t raw_c[GEMM_N * GEMM_N * GEMM_ESIZE];

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  const uint32_t mask = (1u << (env->cfg_sel == 0 ? 8 : 2)) - 1u;
  const unsigned nn = GEMM_N * GEMM_N;
  if (nj_kh_run(&k, env, mask)) return nj_kh_close(&k);
  if (nj_kh_read_raw(&k, NJ_SYM_gemm_t, sizeof(raw_t), raw_t)) return nj_kh_close(&k);
  nj_kh_elems(raw_t, nn, GEMM_ESIZE, got);
  nj_kh_check_tol(&k, "T", got, gemm_t_ref, gemm_t_tol, nn);
  if (nj_kh_read_raw(&k, NJ_SYM_gemm_c, sizeof(raw_c), raw_c)) return nj_kh_close(&k);
  nj_kh_elems(raw_c, nn, GEMM_ESIZE, got);
  nj_kh_check_tol(&k, "C", got, gemm_c_ref, gemm_c_tol, nn);
  nj_kh_check_model(&k, "T", NJ_SYM_gemm_t, raw_t, sizeof(raw_t));
  nj_kh_check_model(&k, "C", NJ_SYM_gemm_c, raw_c, sizeof(raw_c));
  nj_kh_perf(&k, "gemm", mask, nj_kh_read_u32(&k, NJ_SYM_gemm_loop_cycles));
  return nj_kh_close(&k);
}
