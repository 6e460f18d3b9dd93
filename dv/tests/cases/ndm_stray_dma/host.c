/*
 * ndm_stray_dma: an ndmreset while the SoC owes answers to DMA reads and writes; after the
 * release a new DMA copy from the SoC must complete on its own data (debug chapter, Reset and
 * ndmreset: transactions outstanding at the ndmreset are dropped, the SoC is not reset by it
 * and answers every request it accepted; power chapter, quiet condition).
 *
 * The SoC memory behind the DMA port (plusargs) reads fill_byte(addr) where never written,
 * answers each AR and AW 2,500 to 4,000 SoC cycles after its handshake, accepts AW and AR at
 * once and each W beat in 5 % of the cycles, so AWs are accepted with W beats still owed.
 * Transfers: rows of ROW bytes, ROWS rows, SOC_STRIDE apart on the SoC side.
 *  1. The host launches B (TCDM src_b to the SoC at EXT_B), then A (the SoC at EXT_A to
 *     TCDM dst_a). 20 SoC cycles after A's first AR the debugger writes dmcontrol.ndmreset
 *     = 1, and 0 twenty cycles later; ndmresetpending must clear within PENDING_LIMIT
 *     SoC cycles. At the reset A's reads must be open and an AW of B must owe W beats.
 *  2. Right after the release the host lowers QREQn: the Q-channel agent fails the test if
 *     QACCEPTn falls while the memory holds an unanswered request.
 *  3. The image is loaded again and C copies the SoC at EXT_C to TCDM dst_c: C completes
 *     with status OK and dst_c holds fill_byte of its source addresses.
 *  4. The dropped B wrote nothing after the reset but WSTRB-0 beats and the beat that was
 *     waiting at the face as the reset asserted (AXI holds its payload until accepted): at
 *     most that one W beat with a strobe bit set after the reset, and every byte of B's SoC
 *     region holds its fill value, or in
 *     B's rows the byte B carries (written by a beat accepted before the reset).
 *  5. Once the memory has answered everything, a quiesce must be accepted; B is then run
 *     again (status OK), so the model's view of the DMA port's memory holds again.
 * Without a design (stand-alone model run) steps 1, 2 and 4 are skipped.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_test_host.h"
#include "../../common/nj_soc_mem_host.h"
#include "kernel_syms.h"
#include "nj_dma.h"
#include "nj_tb_dmi.h"

#define ROW 256u
#define ROWS 8u
#define SOC_STRIDE 512u
#define BUF_BYTES (ROW * ROWS)
#define EXT_A 0x80100000u
#define EXT_B 0x80200000u
#define EXT_C 0x80300000u
#define WAIT_LIMIT 20000u
#define NDM_AFTER_AR 20u
#define NDM_GAP 20u
#define PENDING_LIMIT 20000u
#define IDLE_LIMIT 20000u
#define QCH_LIMIT 20000u
#define DMA_POLLS 2000u

/* The memory model's contents where never written (+axi_d_fill: nj_axi_mem_cfg::fill_byte). */
static uint8_t fill_byte(uint32_t a)
{
    uint32_t h = a * 0x9e3779b1u;
    return (uint8_t)((h >> 24) ^ (a & 0xffu));
}

/* Byte i of B's source, src_b. */
static uint8_t src_b_byte(uint32_t i)
{
    return (uint8_t)(0xa5u ^ (i * 29u + (i >> 8)));
}

static void desc_rows(nj_dma_desc_t *d, uint32_t dst, uint32_t src, int to_soc)
{
    nj_dma_desc_1d(d, dst, src, ROW);
    d->reps1 = ROWS;
    d->src_stride1 = (int32_t)(to_soc ? ROW : SOC_STRIDE);
    d->dst_stride1 = (int32_t)(to_soc ? SOC_STRIDE : ROW);
}

/* Loads the image and writes B's source pattern into src_b. */
static void load_all(nj_t *c, const nj_host_env_t *env)
{
    static uint8_t buf[BUF_BYTES];
    for (uint32_t i = 0; i < BUF_BYTES; i++) {
        buf[i] = src_b_byte(i);
    }
    check(nj_load(c, env->image, env->image_len) == NJ_OK, "image load");
    check(nj_write_block(c, NJ_SYM_src_b - env->cluster_base, buf, BUF_BYTES) == NJ_OK,
          "src_b write");
}

static void dma_run(nj_t *c, const nj_dma_desc_t *d, const char *what)
{
    char msg[160];
    uint32_t id = 0;
    nj_status_t st = nj_dma_copy(c, d, &id);
    snprintf(msg, sizeof(msg), "DMA launch of %s: %s", what, nj_dma_strerror(st));
    check(st == NJ_OK, msg);
    if (st == NJ_OK) {
        st = nj_dma_wait(c, id, DMA_POLLS);
        snprintf(msg, sizeof(msg), "DMA transfer %s: %s", what, nj_dma_strerror(st));
        check(st == NJ_OK, msg);
    }
}

/* dst_c against fill_byte of C's source addresses; the first difference is reported. */
static void check_dst_c(nj_t *c, const nj_host_env_t *env)
{
    static uint8_t buf[BUF_BYTES];
    char msg[200];
    unsigned bad = 0;
    check(nj_read_block(c, NJ_SYM_dst_c - env->cluster_base, buf, BUF_BYTES) == NJ_OK,
          "dst_c read");
    for (uint32_t i = 0; i < BUF_BYTES; i++) {
        uint8_t e = fill_byte(EXT_C + (i / ROW) * SOC_STRIDE + i % ROW);
        if (buf[i] != e) {
            if (bad++ == 0) {
                snprintf(msg, sizeof(msg), "dst_c byte %u: 0x%02x, expected 0x%02x", i, buf[i], e);
                check(0, msg);
            }
        }
    }
    printf("HOST: dst_c: %u of %u bytes differ from the SoC source\n", bad, BUF_BYTES);
}

/* B's SoC region after the dropped transfer; returns the bytes B had written. */
static unsigned check_region_b(void)
{
    char msg[200];
    unsigned written = 0;
    unsigned bad = 0;
    for (uint32_t off = 0; off < ROWS * SOC_STRIDE; off += 4) {
        uint32_t w = (uint32_t)mem_query(NJ_MEM_DMA, NJ_MEM_Q_WORD, EXT_B + off);
        for (uint32_t k = 0; k < 4; k++) {
            uint32_t o = off + k;
            uint8_t got = (uint8_t)(w >> (8 * k));
            uint8_t fill = fill_byte(EXT_B + o);
            int in_row = (o % SOC_STRIDE) < ROW;
            uint8_t carried = src_b_byte((o / SOC_STRIDE) * ROW + o % SOC_STRIDE);
            if (got == fill) {
                continue;
            }
            if (in_row && got == carried) {
                written++;
                continue;
            }
            if (bad++ == 0) {
                snprintf(msg, sizeof(msg), "SoC memory 0x%08x: 0x%02x, expected its fill 0x%02x"
                         "%s", EXT_B + o, got, fill, in_row ? " or the byte B carries" : "");
                check(0, msg);
            }
        }
    }
    return written;
}

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c = host_open(env);
    nj_dma_desc_t da, db, dc;
    uint32_t id_a = 0, id_b = 0;
    uint64_t ar_a, aw_b, released, strb, waiting, zero, rd_open, wr_open, w_owed;
    unsigned written;
    char msg[200];
    if (c == NULL) {
        return 1;
    }
    desc_rows(&da, NJ_SYM_dst_a, EXT_A, 0);
    desc_rows(&db, EXT_B, NJ_SYM_src_b, 1);
    desc_rows(&dc, NJ_SYM_dst_c, EXT_C, 0);
    load_all(c, env);
    if (!design_runs()) {
        dma_run(c, &dc, "C");
        check_dst_c(c, env);
        dma_run(c, &db, "B");
        nj_close(c);
        return g_failed;
    }

    /* 1. B and A launched, the ndmreset while both are open at the SoC */
    check(nj_tb_dmi_write(NJ_DM_DMCONTROL, NJ_DMC_DMACTIVE) == 0, "dmactive");
    check(nj_dma_copy(c, &db, &id_b) == NJ_OK, "DMA launch of B");
    check(nj_dma_copy(c, &da, &id_a) == NJ_OK, "DMA launch of A");
    ar_a = mem_wait(NJ_MEM_DMA, 0, EXT_A, WAIT_LIMIT);
    if (ar_a == NJ_MEM_NO_CYCLE) {
        nj_close(c);
        return 1;
    }
    aw_b = mem_query(NJ_MEM_DMA, NJ_MEM_Q_AW_CYCLE, EXT_B);
    ndmreset_pulse(ar_a + NDM_AFTER_AR, NDM_GAP);
    released = wait_ndmreset_release(PENDING_LIMIT);
    rd_open = mem_query(NJ_MEM_DMA, NJ_MEM_Q_MARK_RD_OPEN, 0);
    wr_open = mem_query(NJ_MEM_DMA, NJ_MEM_Q_MARK_WR_OPEN, 0);
    w_owed = mem_query(NJ_MEM_DMA, NJ_MEM_Q_MARK_W_OWED, 0);
    printf("HOST: B's first AW at SoC cycle %llu, A's first AR at %llu, the reset at %llu, "
           "released (ndmresetpending 0) at %llu\n", (unsigned long long)aw_b,
           (unsigned long long)ar_a,
           (unsigned long long)mem_query(NJ_MEM_DMA, NJ_MEM_Q_MARK_CYCLE, 0),
           (unsigned long long)released);
    printf("HOST: at the reset: %llu ARs and %llu AWs unanswered, %llu AWs owing W beats\n",
           (unsigned long long)rd_open, (unsigned long long)wr_open,
           (unsigned long long)w_owed);
    check(rd_open >= 1, "no read of A open at the SoC at the ndmreset");
    check(w_owed >= 1, "no AW of B owing W beats at the ndmreset");

    /* 2. a quiesce right after the release */
    quiesce_try("right after the release", QCH_LIMIT);

    /* 3. C after the reload */
    load_all(c, env);
    dma_run(c, &dc, "C (after the ndmreset)");
    check_dst_c(c, env);

    /* 4. what the dropped B wrote */
    strb = mem_query(NJ_MEM_DMA, NJ_MEM_Q_W_STRB_SINCE_MARK, 0);
    waiting = mem_query(NJ_MEM_DMA, NJ_MEM_Q_MARK_W_WAITING, 0);
    zero = mem_query(NJ_MEM_DMA, NJ_MEM_Q_W_ZERO_SINCE_MARK, 0);
    written = check_region_b();
    printf("HOST: after the reset the DMA port's memory took %llu W beats with strobes and "
           "%llu with WSTRB 0; B's region holds %u bytes B wrote before the reset\n",
           (unsigned long long)strb, (unsigned long long)zero, written);
    printf("PERF ndm_stray_dma_release_soc_cycles %llu\n",
           (unsigned long long)(released - mem_query(NJ_MEM_DMA, NJ_MEM_Q_MARK_CYCLE, 0)));
    snprintf(msg, sizeof(msg),
             "%llu W beats with strobes reached the SoC after the ndmreset (%llu waiting at it)",
             (unsigned long long)strb, (unsigned long long)waiting);
    check(strb <= waiting, msg);

    /* 5. quiesce with everything answered, then B again */
    if (wait_mem_idle(NJ_MEM_DMA, IDLE_LIMIT) != NJ_MEM_NO_CYCLE) {
        check(quiesce_try("once the SoC has answered everything", QCH_LIMIT) == NJ_HOST_OKAY,
              "no quiesce accept with every request answered");
    }
    dma_run(c, &db, "B (again, after the checks)");
    nj_close(c);
    return g_failed;
}
