/* host_load_64k: cycles to load an image into TCDM over the host AXI slave, two ways. The
 * regression loads 16 KiB (CI time; the single-access path takes about 180,000 cycles for
 * 64 KiB); defining NJ_LOAD_64K for the host program selects 64 KiB at edge_main:
 *   - single accesses: nj_write_block, one 64-bit single-beat write per word (how nj_load
 *     wrote images before it used the register-access layer's burst write);
 *   - bursts: nj_load of an image of one section, which writes through write_burst (INCR
 *     bursts of 256 beats on the DPI back end).
 * The two loads go to the two halves of the TCDM with different random data; the
 * final-memory scoreboard compares every word with the model, which saw every write. Prints
 * PERF host_load_single_cycles and PERF host_load_burst_cycles (cluster cycles). */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

static uint64_t now(const nj_host_env_t *env)
{
    unsigned resp = 0;
    return env->access(NJ_HOST_NOW, 0, 0, 0, &resp);
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_t *c;
    uint32_t len;
    uint8_t *data;
    uint8_t *img;
    uint64_t t0;
    uint64_t t1;
    uint64_t t2;
    uint32_t x = 0x12345678u;
    char name[64];
    if (st != NJ_OK || (c = nj_open_ral(&ral, &st)) == NULL) {
        env->fail("cannot open the driver over the DPI back end");
        return 1;
    }
#ifdef NJ_LOAD_64K
    len = nj_tcdm_bytes(c) >= 0x20000u ? 0x10000u : 0x4000u;
#else
    len = 0x4000u;
#endif
    data = malloc(len);
    img = malloc(len + 16u);
    if (data == NULL || img == NULL) {
        env->fail("out of memory");
        return 1;
    }
    for (uint32_t i = 0; i < len; i++) {
        x ^= x << 13;
        x ^= x >> 17;
        x ^= x << 5;
        data[i] = (uint8_t)x;
    }
    /* NJI1 image: one section of len bytes at TCDM offset len. */
    memcpy(img, "NJI1", 4);
    img[4] = 1;
    img[5] = img[6] = img[7] = 0;
    for (unsigned k = 0; k < 4; k++) {
        img[8 + k] = (uint8_t)(len >> (8 * k));
        img[12 + k] = (uint8_t)(len >> (8 * k));
    }
    for (uint32_t i = 0; i < len; i++) {
        img[16 + i] = (uint8_t)(data[i] ^ 0xa5u);
    }
    t0 = now(env);
    st = nj_write_block(c, NJ_TCDM_OFFSET, data, len);
    t1 = now(env);
    if (st == NJ_OK) {
        st = nj_load(c, img, len + 16u);
    }
    t2 = now(env);
    if (st != NJ_OK) {
        env->fail(nj_strerror(st));
        return 1;
    }
    snprintf(name, sizeof(name), "host_load_%uk_single_cycles", len / 1024u);
    env->perf(name, (double)(t1 - t0), "cycles");
    snprintf(name, sizeof(name), "host_load_%uk_burst_cycles", len / 1024u);
    env->perf(name, (double)(t2 - t1), "cycles");
    free(data);
    free(img);
    nj_close(c);
    return 0;
}
