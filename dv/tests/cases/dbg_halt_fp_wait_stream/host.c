/*
 * dbg_halt_fp_wait_stream: a halt request while execute waits behind the FP subsystem (debug
 * chapter, "FP subsystem and FREP on halt"); steps and checks in nj_dbg_fp_wait_host.h.
 *  case stream: nj_ssr = 1, fadd ft5, ft0, ft1 with no stream job, a fence that waits in
 *  execute, a spin; no FREP loop, so the halt request 300 cycles later is served by the
 *  time-out: the abort 1024 cycles after the request, then halted (at most 1024 + 64
 *  cycles at the hart's port, at least 1000 with the estimate's granularity); dpc =
 *  fpw_after_fence; the fadd is discarded (f5 unchanged).
 * Both configurations. PERF dbg_halt_fp_wait_stream_cycles: the hart's halt latency
 * (estimate from the debugger's view less the baseline's DMI share).
 */
#include <stdint.h>

#include "../../common/nj_dbg_fp_wait_host.h"
#include "kernel_syms.h"
#include "nj_host_env.h"

int nj_host_main(const nj_host_env_t *env)
{
    const struct fpw_case k = {
        .name = "stream",
        .reps = 0u,
        .list = 0u,
        .acc = 5u,
        .delay = 300u,
        .lat_min = 1000u,
        .lat_max = 1088u,
        .sym_start = NJ_SYM__start,
        .sym_flags = NJ_SYM_fpw_flags,
        .sym_spin0 = NJ_SYM_spin0,
        .sym_spin0_end = NJ_SYM_spin0_end,
        .sym_after_fence = NJ_SYM_fpw_after_fence,
        .sym_list = 0u,
        .sym_result = NJ_SYM_fpw_result,
    };
    return fpw_run(env, &k);
}
