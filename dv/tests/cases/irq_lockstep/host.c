/* irq_lockstep host program: wakes every hart, then, while they compute, polls each hart's
 * ready flag in TCDM and raises that hart's external interrupt line once it is set; after
 * the EOC interrupt it lowers the lines and checks every hart's code (nj_host_all.c). */
#include <stdint.h>
#include <stdio.h>

#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"

static int irq_raise_ext(const nj_host_env_t *env, nj_t *c)
{
    uint32_t harts = nj_num_harts(c);
    uint32_t raised = 0;
    unsigned resp = 0;
    for (unsigned n = 0; n < 20000 && raised != (1u << harts) - 1u; n++) {
        for (uint32_t h = 0; h < harts; h++) {
            uint32_t ready = 0;
            if ((raised >> h) & 1u) {
                continue;
            }
            if (nj_read32(c, NJ_SYM_irq_blocks - env->cluster_base + 32u * h + 20u, &ready) !=
                NJ_OK) {
                return 1;
            }
            if (ready) {
                raised |= 1u << h;
                env->access(NJ_HOST_EXT_IRQ, raised, 0, 0, &resp);
            }
        }
        env->access(NJ_HOST_DELAY, 50, 0, 0, &resp);
    }
    if (raised != (1u << harts) - 1u) {
        /* Report each hart's block (kernel.S): where a hart stopped. */
        for (uint32_t h = 0; h < harts; h++) {
            uint32_t b[7] = {0};
            for (unsigned i = 0; i < 7; i++) {
                nj_read32(c, NJ_SYM_irq_blocks - env->cluster_base + 32u * h + 4u * i, &b[i]);
            }
            printf("HOST: hart %u: msi %u mti %u mei %u nested %u in_mti %u ready %u tdone %u\n",
                   h, b[0], b[1], b[2], b[3], b[4], b[5], b[6]);
        }
        return 1;
    }
    return 0;
}

#define NJ_HOST_ALL_AFTER_WAKE(env, c) irq_raise_ext(env, c)
#include "nj_host_all.c"
