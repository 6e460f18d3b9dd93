/*
 * Host program of relu: loads the image, wakes hart 0, waits for EOC and checks y bit for
 * bit against NumPy's reference (the bound is zero, see gen.py) and against the model's
 * memory. Prints PERF relu_loop_cycles and PERF relu_fpu_utilization.
 */
#include "../../../sw/nj_kernel_host.h"
#include "expected.h"

static uint8_t raw[RELU_N * RELU_ESIZE];

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  unsigned bad = 0;
  if (nj_kh_run(&k, env, 0x1u)) return nj_kh_close(&k);
  if (nj_kh_read_raw(&k, NJ_SYM_relu_y, sizeof(raw), raw)) return nj_kh_close(&k);
  for (unsigned i = 0; i < RELU_N; i++) {
    uint64_t v = 0;
    memcpy(&v, raw + i * RELU_ESIZE, RELU_ESIZE);
    if (v != relu_ref[i] && bad++ == 0) {
      snprintf(k.msg, sizeof(k.msg), "y[%u] = 0x%016llx, NumPy 0x%016llx", i,
               (unsigned long long)v, (unsigned long long)relu_ref[i]);
      nj_kh_fail(&k, k.msg);
    }
  }
  printf("HOST: relu: %u of %u elements differ from NumPy (bound 0)\n", bad, RELU_N);
  nj_kh_check_model(&k, "y", NJ_SYM_relu_y, raw, sizeof(raw));
  nj_kh_perf(&k, "relu", 0x1u, nj_kh_read_u32(&k, NJ_SYM_relu_loop_cycles));
  return nj_kh_close(&k);
}
