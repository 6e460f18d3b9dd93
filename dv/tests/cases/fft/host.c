/*
 * Host program of fft: loads the image (input and the host's twiddles), wakes every hart,
 * waits for EOC and checks the 256 complex outputs (bit-reversed order) against NumPy's
 * wide-format DFT within the bound propagated in gen.py, and against the model's memory
 * (bit for bit). Prints PERF fft_loop_cycles and PERF fft_fpu_utilization.
 */
#include "../../../sw/nj_kernel_host.h"
#include "expected.h"

static double got[2 * FFT_N];
static uint8_t raw[2 * FFT_N * FFT_ESIZE];

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  const uint32_t mask = (1u << (env->cfg_sel == 0 ? 8 : 2)) - 1u;
  if (nj_kh_run(&k, env, mask)) return nj_kh_close(&k);
  if (nj_kh_read_raw(&k, NJ_SYM_fft_buf0, sizeof(raw), raw)) return nj_kh_close(&k);
  nj_kh_elems(raw, 2 * FFT_N, FFT_ESIZE, got);
  nj_kh_check_tol(&k, "X", got, fft_ref, fft_tol, 2 * FFT_N);
  nj_kh_check_model(&k, "X", NJ_SYM_fft_buf0, raw, sizeof(raw));
  nj_kh_perf(&k, "fft", mask, nj_kh_read_u32(&k, NJ_SYM_fft_loop_cycles));
  return nj_kh_close(&k);
}
