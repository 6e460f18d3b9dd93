/*
 * Host program of monte_carlo_pi: loads the image, wakes every hart, waits for EOC and
 * checks each hart's count against the exact integer reference within the band bound of
 * gen.py, the AMO total against the sum of the counts, and pi against 4 total / points
 * rounded once; the model's memory must match bit for bit. Prints PERF
 * monte_carlo_pi_loop_cycles and PERF monte_carlo_pi_fpu_utilization.
 */
#include "../../../sw/nj_kernel_host.h"
#include "expected.h"

int nj_host_main(const nj_host_env_t *env) {
  nj_kh_t k;
  const uint32_t mask = (1u << MC_HARTS) - 1u;
  uint32_t counts[MC_HARTS];
  uint32_t sum = 0, total, band = 0;
  uint8_t raw_pi[8];
  double pi = 0.0, want;
  if (nj_kh_run(&k, env, mask)) return nj_kh_close(&k);
  if (nj_kh_read_raw(&k, NJ_SYM_mc_count, sizeof(counts), counts)) return nj_kh_close(&k);
  for (unsigned h = 0; h < MC_HARTS; h++) {
    const uint32_t c = counts[h];
    const uint32_t d = c > mc_ref_count[h] ? c - mc_ref_count[h] : mc_ref_count[h] - c;
    printf("HOST: hart %u: %u of %u points inside, exact %u, bound %u\n", h, c, MC_N,
           mc_ref_count[h], mc_band[h]);
    if (d > mc_band[h]) {
      snprintf(k.msg, sizeof(k.msg), "hart %u count %u, exact %u, bound %u", h, c,
               mc_ref_count[h], mc_band[h]);
      nj_kh_fail(&k, k.msg);
    }
    sum += c;
    band += mc_band[h];
  }
  total = nj_kh_read_u32(&k, NJ_SYM_mc_total);
  if (total != sum) {
    snprintf(k.msg, sizeof(k.msg), "AMO total %u, sum of the counts %u", total, sum);
    nj_kh_fail(&k, k.msg);
  }
  if (nj_kh_read_raw(&k, NJ_SYM_mc_pi, MC_FP64 ? 8 : 4, raw_pi)) return nj_kh_close(&k);
  nj_kh_elems(raw_pi, 1, MC_FP64 ? 8 : 4, &pi);
  if (MC_FP64) {
    want = (4.0 * (double)total) / (double)(MC_N * MC_HARTS);
  } else {
    volatile float f = (4.0f * (float)total) / (float)(MC_N * MC_HARTS);
    want = (double)f;
  }
  printf("HOST: total %u (exact %u, bound %u), pi %.9f (expected %.9f)\n", total, mc_ref_total,
         band, pi, want);
  if (pi != want) {
    snprintf(k.msg, sizeof(k.msg), "pi %.17g, expected 4 * %u / %u = %.17g", pi, total,
             MC_N * MC_HARTS, want);
    nj_kh_fail(&k, k.msg);
  }
  nj_kh_check_model(&k, "counts", NJ_SYM_mc_count, counts, sizeof(counts));
  nj_kh_check_model(&k, "total", NJ_SYM_mc_total, &total, 4);
  nj_kh_check_model(&k, "pi", NJ_SYM_mc_pi, raw_pi, MC_FP64 ? 8 : 4);
  nj_kh_perf(&k, "monte_carlo_pi", mask, nj_kh_read_u32(&k, NJ_SYM_mc_loop_cycles));
  return nj_kh_close(&k);
}
