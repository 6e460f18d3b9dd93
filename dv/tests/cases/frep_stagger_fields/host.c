/*
 * frep_stagger_fields: host program. Loads the image, wakes hart 0 and waits for its EOC:
 * the kernel compares each case's stored register file with the generator's reference
 * (gen.py, from the staggering rule of the ISA chapter) and returns 0 or the first
 * mismatch (1 + case * 32 + register). The host then reads every stored register file
 * (got[]) from the TCDM and compares it with the same references itself, printing each
 * mismatch with both values, and compares got[] with the model's memory where a model
 * runs. The EOC code must be 0.
 */
#include <inttypes.h>
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "cases.h"
#include "kernel_syms.h"

#define TIMEOUT 2000000u

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c = host_open_load(env);
    uint32_t done = 0;
    uint32_t code = 0;
    unsigned bad = 0;
    char msg[200];
    if (c == NULL) {
        return 1;
    }
    check(nj_wake(c, 0x1u) == NJ_OK, "wake");
    check(nj_wait_irq(c, NJ_IRQ_EOC, TIMEOUT) == NJ_OK, "EOC interrupt");
    check(nj_eoc_read(c, 0, &done, &code) == NJ_OK, "EOC read");
    printf("HOST: hart 0 EOC done %u code 0x%08x\n", done, code);
    for (unsigned i = 0; i < NCASES; i++) {
        for (unsigned r = 0; r < 32; r++) {
            const uint32_t addr = NJ_SYM_got + (uint32_t)((i * 32u + r) * sizeof(reg_t));
            uint64_t v = 0;
            uint64_t ref = 0;
            check(nj_read_block(c, addr - env->cluster_base, &v, sizeof(reg_t)) == NJ_OK,
                  "got[] read");
            if ((reg_t)v != case_exp[i][r]) {
                snprintf(msg, sizeof(msg),
                         "case %c: f%u = 0x%0*" PRIx64 ", expected 0x%0*" PRIx64, case_name[i],
                         r, (int)(2 * sizeof(reg_t)), (uint64_t)(reg_t)v,
                         (int)(2 * sizeof(reg_t)), (uint64_t)case_exp[i][r]);
                check(0, msg);
                bad++;
            }
            if (env->ref_read(addr, sizeof(reg_t), &ref) == 0 && (reg_t)ref != (reg_t)v) {
                snprintf(msg, sizeof(msg), "case %c: f%u differs from the model's memory",
                         case_name[i], r);
                check(0, msg);
            }
        }
    }
    printf("HOST: %u cases, %u registers differ from the staggering rule\n", NCASES, bad);
    snprintf(msg, sizeof(msg), "hart 0 EOC done %u code 0x%x (first failed check)", done, code);
    check(done && code == 0, msg);
    nj_close(c);
    return g_failed;
}
