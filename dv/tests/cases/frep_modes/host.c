/* Host program of frep_modes: wakes hart 0 and checks its EOC code (the kernel compares
 * the register files after each frep with the generator). */
#include "../../common/nj_result_host.h"

int nj_host_main(const nj_host_env_t *env) { return nj_result_host(env, 0x1u, 2000000u, 0, 0); }
