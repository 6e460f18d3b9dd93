/*
 * Host program of knn: loads the image, wakes every hart, waits for EOC and checks, per
 * query, the K indices against NumPy's (exactly: the generator keeps the distances apart by
 * more than twice the bound) and the K squared distances against NumPy's within the bound
 * derived in gen.py; indices and distances must match the model's memory bit for bit.
 * Prints PERF knn_loop_cycles and PERF knn_fpu_utilization.
 */
#include "../../../sw/nj_kernel_host.h"
#include "expected.h"

static double got[KNN_Q * KNN_K];
static int32_t idx[KNN_Q * KNN_K];
static uint8_t raw[KNN_Q * KNN_K * KNN_ESIZE];

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  const uint32_t mask = (1u << (env->cfg_sel == 0 ? 8 : 2)) - 1u;
  const unsigned n = KNN_Q * KNN_K;
  unsigned bad = 0;
  if (nj_kh_run(&k, env, mask)) return nj_kh_close(&k);
  if (nj_kh_read_raw(&k, NJ_SYM_knn_idx, sizeof(idx), idx)) return nj_kh_close(&k);
  for (unsigned i = 0; i < n; i++) {
    if (idx[i] != knn_ref_idx[i] && bad++ == 0) {
      snprintf(k.msg, sizeof(k.msg), "query %u neighbour %u: index %d, NumPy %d", i / KNN_K,
               i % KNN_K, idx[i], knn_ref_idx[i]);
      nj_kh_fail(&k, k.msg);
    }
  }
  printf("HOST: knn: %u of %u neighbour indices differ from NumPy\n", bad, n);
  if (nj_kh_read_raw(&k, NJ_SYM_knn_dist, sizeof(raw), raw)) return nj_kh_close(&k);
  nj_kh_elems(raw, n, KNN_ESIZE, got);
  nj_kh_check_tol(&k, "dist", got, knn_ref_dist, knn_tol, n);
  nj_kh_check_model(&k, "idx", NJ_SYM_knn_idx, idx, sizeof(idx));
  nj_kh_check_model(&k, "dist", NJ_SYM_knn_dist, raw, sizeof(raw));
  nj_kh_perf(&k, "knn", mask, nj_kh_read_u32(&k, NJ_SYM_knn_loop_cycles));
  return nj_kh_close(&k);
}
