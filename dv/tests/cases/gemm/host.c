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

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  const uint32_t mask = (1u << (env->cfg_sel == 0 ? 8 : 2)) - 1u;
  const unsigned nn = GEMM_N * GEMM_N;
  if (nj_kh_run(&k, env, mask)) return nj_kh_close(&k);
  if (nj_kh_read_elems(&k, NJ_SYM_gemm_t, nn, GEMM_ESIZE, got)) return nj_kh_close(&k);
  nj_kh_check_tol(&k, "T", got, gemm_t_ref, gemm_t_tol, nn);
  if (nj_kh_read_elems(&k, NJ_SYM_gemm_c, nn, GEMM_ESIZE, got)) return nj_kh_close(&k);
  nj_kh_check_tol(&k, "C", got, gemm_c_ref, gemm_c_tol, nn);
  nj_kh_check_model(&k, "T", NJ_SYM_gemm_t, nn * GEMM_ESIZE);
  nj_kh_check_model(&k, "C", NJ_SYM_gemm_c, nn * GEMM_ESIZE);
  nj_kh_perf(&k, "gemm", mask, nj_kh_read_u32(&k, NJ_SYM_gemm_loop_cycles));
  return nj_kh_close(&k);
}
