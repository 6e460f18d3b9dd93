/* Host program of ecc_inject_ctrl: wakes hart 0 and checks its EOC code (the kernel checks
 * the injection-register semantics). */
#include "../../common/nj_result_host.h"

int nj_host_main(const nj_host_env_t *env) {
  return nj_result_host(env, 0x1u, 2000000u, 0, 0);
}
