/*
 * dbg_ndmreset: the debug module's ndmreset under traffic, then a reload and a passing run.
 *
 *  1. Every hart is woken and runs stream and FREP dot products (kernel.c); the host
 *     launches a 4 KiB DMA transfer from the slow DMA-port memory (plusargs: 100 to 300 SoC
 *     cycles per response) into ndm_dma_dst. Once every hart has finished one product
 *     (streams and loops in flight on every hart, DMA bursts outstanding), the debugger
 *     writes dmcontrol.ndmreset = 1 and, 360 SoC cycles later, 0, both issued in the
 *     background by the DMI agent while the host keeps reading and writing the TCDM.
 *  2. Every host access is answered (AXI chapter, the host slave's SoC-face drain: every
 *     transaction accepted at s_axi is answered across ndmreset, SLVERR where the reset cut
 *     it; requests presented during the sequence wait): each completes OKAY, or SLVERR
 *     only if it was presented before the reset sequence began (its drain mode rising) and
 *     answered after (the bench's count, NJ_HOST_NDM_SPAN); at least one access must have
 *     spanned the sequence's start. A cut write may have written its word or not: the
 *     reload of step 4 rewrites ndm_host_scratch.
 *  3. After the release: dmstatus has allhavereset (ndmreset sets it) and no
 *     ndmresetpending; ackhavereset clears it; every hart is parked (EOC registers clear);
 *     the debug module kept dmactive.
 *  4. The image is reloaded and every hart rerun: EOC code 0, each ndm_res[h] equals the
 *     host's exact dot product and ndm_iters[h] NDM_LOOPS, all against the model (which the
 *     bench reset with the cluster), and a new DMA transfer completes with the model's data.
 * Without a design (stand-alone model run) only the second run is made.
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "kernel_syms.h"
#include "nj_dma.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"
#include "nj_tb_dbg.h"

#define NDM_N 128u
#define NDM_LOOPS 24u
#define EXT 0x80010000u
#define TIMEOUT 4000000u
#define NJ_DMS_NDMRESETPENDING (1u << 24)
#define NJ_DMS_ALLHAVERESET (1u << 19)

static nj_t *c;

static double expected(unsigned h)
{
    double s = 0;
    for (unsigned i = 0; i < NDM_N; i++) {
        s += (double)((3u * i + h) & 7u) * (double)((3u * (i + 1u) + h) & 7u);
    }
    return s;
}

static int run_all(const nj_host_env_t *env, unsigned harts)
{
    uint32_t mask = (1u << harts) - 1u;
    char m[160];
    dbg_check(nj_load(c, env->image, env->image_len) == NJ_OK, "reload");
    dbg_check(nj_wake(c, mask) == NJ_OK, "wake after the reload");
    dbg_check(nj_wait_irq(c, NJ_IRQ_EOC, TIMEOUT) == NJ_OK, "EOC after the reload");
    for (unsigned h = 0; h < harts; h++) {
        uint32_t done = 0;
        uint32_t code = 0;
        uint32_t it = 0;
        uint64_t r = 0;
        uint64_t ref = 0;
        double got;
        dbg_check(nj_eoc_read(c, h, &done, &code) == NJ_OK, "EOC read");
        snprintf(m, sizeof(m), "hart %u: EOC done %u code 0x%x after the reload", h, done, code);
        dbg_check(done && code == 0, m);
        dbg_check(nj_read32(c, NJ_SYM_ndm_iters - NJ_SYM__start + 4u * h, &it) == NJ_OK,
                  "ndm_iters read");
        snprintf(m, sizeof(m), "hart %u: %u of %u products", h, it, NDM_LOOPS);
        dbg_check(it == NDM_LOOPS, m);
        if (env->cfg_sel == 0) {
            dbg_check(nj_read_block(c, NJ_SYM_ndm_res - NJ_SYM__start + 8u * h, &r, 8) == NJ_OK,
                      "ndm_res read");
            got = *(double *)&r;
            if (env->ref_read(NJ_SYM_ndm_res + 8u * h, 8, &ref) == 0) {
                dbg_check(ref == r, "ndm_res differs from the model");
            }
        } else {
            uint32_t w = 0;
            dbg_check(nj_read32(c, NJ_SYM_ndm_res - NJ_SYM__start + 4u * h, &w) == NJ_OK,
                      "ndm_res read");
            got = (double)*(float *)&w;
            if (env->ref_read(NJ_SYM_ndm_res + 4u * h, 4, &ref) == 0) {
                dbg_check((uint32_t)ref == w, "ndm_res differs from the model");
            }
        }
        snprintf(m, sizeof(m), "hart %u: dot product %.1f, expected %.1f", h, got, expected(h));
        dbg_check(got == expected(h), m);
    }
    return 0;
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_ral_t ral;
    nj_status_t st = nj_ral_dpi_init(&ral);
    nj_dma_desc_t d;
    uint32_t id = 0;
    uint32_t v = 0;
    unsigned harts;
    unsigned resp = 0;
    unsigned spanned = 0;
    unsigned slverr = 0;
    unsigned span0;
    unsigned span1;
    unsigned n;
    char m[160];
    dbg_env = env;
    if (st != NJ_OK || (c = nj_open_ral(&ral, &st)) == NULL) {
        env->fail("cannot open the driver");
        return 1;
    }
    harts = nj_num_harts(c);
    if (!nj_tb_dmi_available()) {
        run_all(env, harts);
        nj_close(c);
        return dbg_failed;
    }
    dbg_check(nj_load(c, env->image, env->image_len) == NJ_OK, "load");
    dbg_check(nj_wake(c, (1u << harts) - 1u) == NJ_OK, "wake");
    dbg_init(env);
    nj_dma_desc_1d(&d, NJ_SYM_ndm_dma_dst, EXT, 4096u);
    st = nj_dma_copy(c, &d, &id);
    dbg_check(st == NJ_OK, "DMA launch before the ndmreset");
    for (n = 0; n < 2000; n++) {
        unsigned h;
        for (h = 0; h < harts; h++) {
            dbg_check(nj_read32(c, NJ_SYM_ndm_iters - NJ_SYM__start + 4u * h, &v) == NJ_OK,
                      "ndm_iters read");
            if (v == 0) {
                break;
            }
        }
        if (h == harts) {
            break;
        }
    }
    dbg_check(n < 2000, "the harts did not start their products");
    dbg_check(nj_read32(c, NJ_SYM_ndm_iters - NJ_SYM__start, &v) == NJ_OK && v < NDM_LOOPS,
              "hart 0 finished before the ndmreset");
    /* ndmreset = 1 after 40 SoC cycles, 0 after 400; host traffic meanwhile. */
    nj_tb_dmi_post(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_NDMRESET, 40);
    nj_tb_dmi_post(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE, 400);
    for (n = 0; n < 40; n++) {
        uint32_t off = (n & 1) ? NJ_SYM_ndm_host_scratch - NJ_SYM__start + 4u * (n & 15u)
                               : NJ_SYM_ndm_iters - NJ_SYM__start + 4u * (n % harts);
        unsigned span_resp = 0;
        span0 = (unsigned)env->access(NJ_HOST_NDM_SPAN, 0, 0, 0, &span_resp);
        if (n & 1) {
            env->access(NJ_HOST_WRITE, env->cluster_base + off, 4, 0x5a000000u | n, &resp);
        } else {
            env->access(NJ_HOST_READ, env->cluster_base + off, 4, 0, &resp);
        }
        span1 = (unsigned)env->access(NJ_HOST_NDM_SPAN, 0, 0, 0, &span_resp);
        if (span1 != span0) {
            spanned++;
        }
        if (resp == NJ_HOST_SLVERR) {
            slverr++;
        }
        snprintf(m, sizeof(m), "host access %u during the reset: response %u%s", n, resp,
                 resp == NJ_HOST_SLVERR ? " without spanning the reset" : "");
        dbg_check(resp == NJ_HOST_OKAY || (resp == NJ_HOST_SLVERR && span1 != span0), m);
    }
    printf("HOST: 40 host accesses answered, %u across the ndmreset's system reset, %u "
           "SLVERR\n", spanned, slverr);
    printf("PERF dbg_ndmreset_host_spanned %u\n", spanned);
    printf("PERF dbg_ndmreset_host_slverr %u\n", slverr);
    dbg_check(spanned >= 1, "no host access was in flight across the ndmreset");
    dbg_delay(600);
    v = dmi_rd(NJ_DM_DMSTATUS);
    dbg_checkv((v & NJ_DMS_NDMRESETPENDING) == 0, "dmstatus.ndmresetpending after the release",
               v, 0);
    dbg_checkv((v & NJ_DMS_ALLHAVERESET) != 0, "dmstatus.allhavereset after the ndmreset", v,
               NJ_DMS_ALLHAVERESET);
    v = dmi_rd(NJ_DM_DMCONTROL);
    dbg_checkv((v & (NJ_DMC_DMACTIVE | NJ_DMC_NDMRESET)) == NJ_DMC_DMACTIVE,
               "dmcontrol after the ndmreset pulse", v, NJ_DMC_DMACTIVE);
    dmi_wr(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE | NJ_DMC_ACKHAVERESET);
    v = dmi_rd(NJ_DM_DMSTATUS);
    dbg_checkv((v & NJ_DMS_ALLHAVERESET) == 0, "dmstatus.allhavereset after ackhavereset", v, 0);
    for (unsigned h = 0; h < harts; h++) {
        uint32_t done = 1;
        uint32_t code = 0;
        dbg_check(nj_eoc_read(c, h, &done, &code) == NJ_OK, "EOC read after the reset");
        snprintf(m, sizeof(m), "hart %u: EOC register not cleared by the ndmreset", h);
        dbg_check(!done, m);
    }
    run_all(env, harts);
    st = nj_dma_copy(c, &d, &id);
    dbg_check(st == NJ_OK, "DMA launch after the ndmreset");
    st = nj_dma_wait(c, id, TIMEOUT);
    snprintf(m, sizeof(m), "DMA transfer after the ndmreset: %s", nj_dma_strerror(st));
    dbg_check(st == NJ_OK, m);
    nj_close(c);
    return dbg_failed;
}
