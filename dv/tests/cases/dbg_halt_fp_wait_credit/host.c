/*
 * dbg_halt_fp_wait_credit: a halt request while execute waits behind the FP subsystem (debug
 * chapter, "FP subsystem and FREP on halt"); steps and checks in nj_dbg_fp_wait_host.h.
 *  case credit: the same loop followed by 40 FP instructions, more than the FP subsystem's
 *  queue holds, so an offload waits in execute for a credit; the halt request 200 cycles
 *  after the loop starts must abort the loop and halt the hart within 64 cycles at its
 *  port; dpc = the instruction after the one that waited (inside fpw_list).
 * Both configurations. PERF dbg_halt_fp_wait_credit_cycles: the hart's halt latency
 * (estimate from the debugger's view less the baseline's DMI share).
 */
#include <stdint.h>

#include "../../common/nj_dbg_fp_wait_host.h"
#include "kernel_syms.h"
#include "nj_host_env.h"

int nj_host_main(const nj_host_env_t *env)
{
    const struct fpw_case k = {
        .name = "credit",
        .reps = 200001u,
        .list = 40u,
        .acc = 4u,
        .delay = 200u,
        .lat_min = 0u,
        .lat_max = 64u,
        .sym_start = NJ_SYM__start,
        .sym_flags = NJ_SYM_fpw_flags,
        .sym_spin0 = NJ_SYM_spin0,
        .sym_spin0_end = NJ_SYM_spin0_end,
        .sym_after_fence = NJ_SYM_fpw_after_fence,
        .sym_list = NJ_SYM_fpw_list,
        .sym_result = NJ_SYM_fpw_result,
    };
    return fpw_run(env, &k);
}
