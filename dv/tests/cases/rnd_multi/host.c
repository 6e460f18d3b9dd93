/* rnd_multi host program: wakes every hart; while they run their random programs, writes
 * the host scratch area rnd_host_area (512 bytes, untouched by the harts) with 64-bit and
 * 32-bit single accesses, reads it back and compares, and reads the harts' private regions
 * (traffic on the banks the harts use; the bank scoreboard checks every read). Then every
 * hart must end with EOC code 0 (the kernel checks the LR/SC total) and the model's code. */
#include <stdint.h>
#include <stdio.h>

#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"

#define HOST_AREA_BYTES 512u

static int rnd_host_traffic(const nj_host_env_t *env, nj_t *c)
{
    uint32_t off = NJ_SYM_rnd_host_area - env->cluster_base;
    uint32_t x = 0x2545f491u;
    uint32_t ref[HOST_AREA_BYTES / 4];
    uint32_t got[HOST_AREA_BYTES / 4];
    uint8_t priv[256];
    char msg[120];
    for (uint32_t round = 0; round < 3; round++) {
        for (uint32_t i = 0; i < HOST_AREA_BYTES / 4; i++) {
            x ^= x << 13;
            x ^= x >> 17;
            x ^= x << 5;
            ref[i] = x;
        }
        /* Half with 64-bit block writes, half with 32-bit register-style writes. */
        if (nj_write_block(c, off, ref, HOST_AREA_BYTES / 2) != NJ_OK) {
            return 1;
        }
        for (uint32_t i = HOST_AREA_BYTES / 8; i < HOST_AREA_BYTES / 4; i++) {
            if (nj_write32(c, off + 4u * i, ref[i]) != NJ_OK) {
                return 1;
            }
        }
        if (nj_read_block(c, NJ_SYM_rnd_priv - env->cluster_base + 1024u * round, priv,
                          sizeof(priv)) != NJ_OK) {
            return 1;
        }
        if (nj_read_block(c, off, got, HOST_AREA_BYTES) != NJ_OK) {
            return 1;
        }
        for (uint32_t i = 0; i < HOST_AREA_BYTES / 4; i++) {
            if (got[i] != ref[i]) {
                snprintf(msg, sizeof(msg), "host area word %u: read 0x%08x, wrote 0x%08x", i,
                         got[i], ref[i]);
                env->fail(msg);
                return 1;
            }
        }
    }
    return 0;
}

#define NJ_HOST_ALL_AFTER_WAKE(env, c) rnd_host_traffic(env, c)
#include "nj_host_all.c"
