/*
 * dma_regs_reset: reset values of the DMA register block after power-on, after the cluster
 * reset and after ndmreset, with every register moved away from its reset value and DMA
 * transfers in flight before each reset (DMA chapter, register map; debug chapter, Reset and
 * ndmreset: ndmreset resets the DMA window). Expected values come from the register table
 * (the `_reset` values of nj_dma_regs.h), the DMA chapter and the configuration table of the
 * architecture chapter (8-entry queue: test plan, DMA), never from the design.
 *
 * A check reads every register of the block that a read does not change (LAUNCH is never
 * read there): INFO, DATA_WIDTH, STATUS, DONE_ID, NEXT_ID, ABORT (reads 0), the 16
 * XFER_STATUS entries, and in each of the nine staging sets SRC, DST, LEN, REPS1,
 * SRC_STRIDE1, DST_STRIDE1, REPS2, SRC_STRIDE2, DST_STRIDE2, IRQ_ENABLE, IRQ_STATUS,
 * IRQ_CLEAR (reads 0) and LAST_ID: 139 registers. Sets of harts the configuration lacks
 * read 0 in every register. Each mismatch is printed with set, register, value read and
 * value expected (marked when it is the value the register held before the reset); the
 * first few and a count per check are failure reasons.
 *
 *  1. Power-on: the check against the reset values, before any access to the DMA window.
 *  2. Every register away from its reset value, then a reset under traffic: from the host's
 *     set a TCDM-to-AXI transfer into an SLVERR range (fails with cause 7), from each
 *     present hart's set a 3-D TCDM-to-AXI transfer (all launched by the host, IRQ_ENABLE
 *     set); once all completed the check expects their IDs (from 0 after reset) in LAST_ID,
 *     NEXT_ID and DONE_ID, their XFER_STATUS entries and IRQ_STATUS done (and err for the
 *     host's set). Seeded random values (non-zero, REPS not 1, IRQ_ENABLE not 0) are written
 *     into the ten writable words of all nine sets and read back: present sets hold the
 *     bits within the field widths, absent sets read 0 (and refuse a launch as zero length,
 *     LAST_ID staying 0). Then a long 3-D TCDM-to-AXI transfer and an AXI-to-TCDM transfer
 *     are launched from the host's set (the DMA port's memory answers slowly: plusargs),
 *     the host's set is rewritten with new random values and read back, and STATUS must
 *     show the transfers in flight with DMA-port requests open when the reset comes.
 *  3. The cluster reset (NJ_HOST_RESET, 16 SoC cycles); the driver is opened again and the
 *     check expects every reset value. The image and the source pattern are loaded again.
 *  4. Step 2 again (new random values), then ndmreset through the debug module
 *     (dmcontrol.ndmreset = 1, 20 SoC cycles later 0, dmstatus.ndmresetpending polled until
 *     clear); the driver is opened again and the check expects every reset value.
 *  5. A 2-D AXI-to-TCDM transfer from hart 0's set into dst_final and, from the host's set,
 *     the two transfers the resets cut, all IDs counting from 0 again: every one completes,
 *     dst_final and dst_rows hold the DMA port memory's fill bytes of their sources (the
 *     bytes between the rows keep the image's), the AXI destination of the long transfer
 *     holds the source pattern (sampled rows, read from the memory model), and the check
 *     expects the three transfers' IDs, states and interrupt status. The final-memory
 *     scoreboards compare the TCDM and the DMA port's memory with the model.
 * Each step prints the registers it checked; each reset its cluster cycles (NJ_HOST_NOW).
 * Without a design (stand-alone model run) step 4 is skipped (no debug module), as are the
 * in-flight requirement and the reads of the memory model.
 */
#include <stddef.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../common/nj_test_host.h"
#include "../../common/nj_ndm_host.h"
#include "kernel_syms.h"
#include "nj_dma.h"
#include "nj_dma_regs.h"

#define NUM_SETS 9u
#define HOST_SET 8u
#define XFER_ENTRIES 16u
#define REPORT_LIMIT 4u     /* mismatches of one check passed on as failure reasons */
#define WAIT_POLLS 100000u  /* nj_dma_wait polls */
#define RELEASE_POLLS 4000u /* dmstatus polls, 5 SoC cycles apart */
#define RESET_CYCLES 16u    /* SoC cycles of NJ_HOST_RESET */
#define NDM_GAP 20u         /* SoC cycles between ndmreset = 1 and 0 */

/* DMA-port memory: the failing transfer's SLVERR range (plusargs), the per-set
 * destinations, the long transfer's destination and the AXI sources (fill bytes). */
#define EXT_ERR 0x80400000u
#define EXT_SETS 0x80000000u
#define EXT_LONG 0x80100000u
#define EXT_ROWS 0x80200000u
#define EXT_FINAL 0x80300000u

#define SRC_BYTES 2048u
#define FINAL_BYTES 512u

/* Registers of a staging set that a read does not change, in the order of the map. */
enum {
    R_SRC,
    R_DST,
    R_LEN,
    R_REPS1,
    R_SRC_STRIDE1,
    R_DST_STRIDE1,
    R_REPS2,
    R_SRC_STRIDE2,
    R_DST_STRIDE2,
    R_IRQ_ENABLE,
    R_IRQ_STATUS,
    R_IRQ_CLEAR,
    R_LAST_ID,
    SET_REGS
};
#define WRITABLE_REGS (R_IRQ_ENABLE + 1) /* descriptor words and IRQ_ENABLE */

/* Global registers: INFO to ABORT, then the XFER_STATUS entries. */
enum {
    G_INFO,
    G_DATA_WIDTH,
    G_STATUS,
    G_DONE_ID,
    G_NEXT_ID,
    G_ABORT,
    G_XFER,
    GLB_REGS = G_XFER + 16
};

#define IRQ_DONE NJ_DMA_REGS__STAGEX__IRQ_STATUS__DONE_bm
#define IRQ_ERR NJ_DMA_REGS__STAGEX__IRQ_STATUS__ERR_bm
#define IRQ_BITS (IRQ_DONE | IRQ_ERR)
#define SEQ_MASK NJ_DMA_REGS__NEXT_ID__ID_bm
#define CAUSE_WR_SLVERR 7u
#define DONE_ID_RESET 0xffffu /* DMA chapter, Status: "none" */
#define IRQ_STATUS_RESET 0u   /* set only by a completion since reset (DMA chapter) */

typedef struct {
    const char *name;
    uint32_t off;   /* inside the set */
    uint32_t mask;  /* bits that hold a value */
    uint32_t reset; /* read after reset */
} set_reg_t;

#define SOFF(m) ((uint32_t)offsetof(nj_dma_regs__STAGEx__stride40_t, m))
#define F32(reg) NJ_DMA_REGS__STAGEX__##reg##__VALUE_bm, NJ_DMA_REGS__STAGEX__##reg##__VALUE_reset
#define FREPS(reg) NJ_DMA_REGS__STAGEX__##reg##__COUNT_bm, NJ_DMA_REGS__STAGEX__##reg##__COUNT_reset

static const set_reg_t set_regs[SET_REGS] = {
    {"SRC", SOFF(SRC), F32(SRC)},
    {"DST", SOFF(DST), F32(DST)},
    {"LEN", SOFF(LEN), F32(LEN)},
    {"REPS1", SOFF(REPS1), FREPS(REPS1)},
    {"SRC_STRIDE1", SOFF(SRC_STRIDE1), F32(SRC_STRIDE1)},
    {"DST_STRIDE1", SOFF(DST_STRIDE1), F32(DST_STRIDE1)},
    {"REPS2", SOFF(REPS2), FREPS(REPS2)},
    {"SRC_STRIDE2", SOFF(SRC_STRIDE2), F32(SRC_STRIDE2)},
    {"DST_STRIDE2", SOFF(DST_STRIDE2), F32(DST_STRIDE2)},
    {"IRQ_ENABLE", SOFF(IRQ_ENABLE),
     NJ_DMA_REGS__STAGEX__IRQ_ENABLE__DONE_bm | NJ_DMA_REGS__STAGEX__IRQ_ENABLE__ERR_bm,
     (NJ_DMA_REGS__STAGEX__IRQ_ENABLE__DONE_reset << NJ_DMA_REGS__STAGEX__IRQ_ENABLE__DONE_bp) |
         (NJ_DMA_REGS__STAGEX__IRQ_ENABLE__ERR_reset << NJ_DMA_REGS__STAGEX__IRQ_ENABLE__ERR_bp)},
    {"IRQ_STATUS", SOFF(IRQ_STATUS), IRQ_BITS, IRQ_STATUS_RESET},
    {"IRQ_CLEAR", SOFF(IRQ_CLEAR), 0u, 0u}, /* write-only: reads zero */
    {"LAST_ID", SOFF(LAST_ID), NJ_DMA_REGS__STAGEX__LAST_ID__ID_bm,
     NJ_DMA_REGS__STAGEX__LAST_ID__ID_reset},
};

/* The configuration table of the architecture chapter (DMA width, lanes, outstanding R/W)
 * and the DMA chapter's queue of 8. */
typedef struct {
    unsigned harts, lanes, queue, reads, writes, width;
} dma_cfg_t;
static const dma_cfg_t cfgs[2] = {{8, 8, 8, 16, 8, 512}, {2, 2, 8, 4, 4, 128}};

static const nj_host_env_t *env;
static const dma_cfg_t *cfg;
static nj_t *c;
static uint32_t exp_set[NUM_SETS][SET_REGS];
static uint32_t exp_glb[GLB_REGS];
/* The values expected just before the last reset (a mismatch that equals one is marked). */
static uint32_t held_set[NUM_SETS][SET_REGS];
static uint32_t held_glb[GLB_REGS];
static int held_valid;
static uint32_t rng;
static unsigned n_bad; /* mismatches of the running check */
static const char *n_label;
static uint8_t pattern[SRC_BYTES];

/* The DMA-port memory's bytes never written (+axi_d_fill: nj_axi_mem_cfg::fill_byte). */
static uint8_t fill_byte(uint32_t a)
{
    uint32_t h = a * 0x9e3779b1u;
    return (uint8_t)((h >> 24) ^ (a & 0xffu));
}

static uint32_t rnd(void)
{
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
}

static int present(unsigned s)
{
    return s == HOST_SET || s < cfg->harts;
}

static uint32_t set_off(unsigned s, unsigned r)
{
    return NJ_DMA_OFFSET + (uint32_t)offsetof(nj_dma_regs_t, STAGE) +
           s * (uint32_t)sizeof(nj_dma_regs__STAGEx__stride40_t) + set_regs[r].off;
}

static uint32_t launch_off(unsigned s)
{
    return NJ_DMA_OFFSET + (uint32_t)offsetof(nj_dma_regs_t, STAGE) +
           s * (uint32_t)sizeof(nj_dma_regs__STAGEx__stride40_t) + SOFF(LAUNCH);
}

static uint32_t glb_off(unsigned g)
{
    static const uint32_t offs[G_XFER] = {
        (uint32_t)offsetof(nj_dma_regs_t, INFO),    (uint32_t)offsetof(nj_dma_regs_t, DATA_WIDTH),
        (uint32_t)offsetof(nj_dma_regs_t, STATUS),  (uint32_t)offsetof(nj_dma_regs_t, DONE_ID),
        (uint32_t)offsetof(nj_dma_regs_t, NEXT_ID), (uint32_t)offsetof(nj_dma_regs_t, ABORT)};
    if (g >= G_XFER) {
        return NJ_DMA_OFFSET + (uint32_t)offsetof(nj_dma_regs_t, XFER_STATUS) + 4u * (g - G_XFER);
    }
    return NJ_DMA_OFFSET + offs[g];
}

static void glb_name(unsigned g, char *buf, size_t n)
{
    static const char *names[G_XFER] = {"INFO", "DATA_WIDTH", "STATUS", "DONE_ID", "NEXT_ID",
                                        "ABORT"};
    if (g >= G_XFER) {
        snprintf(buf, n, "XFER_STATUS[%u]", g - G_XFER);
    } else {
        snprintf(buf, n, "%s", names[g]);
    }
}

static uint32_t rd(uint32_t off, const char *what)
{
    char msg[160];
    uint32_t v = 0;
    nj_status_t st = nj_read32(c, off, &v);
    snprintf(msg, sizeof(msg), "read of %s (offset 0x%05x): %s", what, off, nj_strerror(st));
    check(st == NJ_OK, msg);
    return v;
}

static void wr(uint32_t off, uint32_t v, const char *what)
{
    char msg[160];
    nj_status_t st = nj_write32(c, off, v);
    snprintf(msg, sizeof(msg), "write of %s (offset 0x%05x): %s", what, off, nj_strerror(st));
    check(st == NJ_OK, msg);
}

static void mismatch(const char *where, uint32_t got, uint32_t want, const uint32_t *held)
{
    char msg[240];
    snprintf(msg, sizeof(msg), "%s: %s read 0x%08x, expected 0x%08x%s", n_label, where, got, want,
             (held_valid && got == *held) ? " (its value before the reset)" : "");
    printf("HOST: MISMATCH %s\n", msg);
    if (n_bad++ < REPORT_LIMIT) {
        check(0, msg);
    } else {
        g_failed = 1;
    }
}

/* Reset values of the whole block; at a reset (held 1) the values expected before it are
 * kept for the mismatch reports. */
static void expect_reset(int held)
{
    if (held) {
        memcpy(held_set, exp_set, sizeof(held_set));
        memcpy(held_glb, exp_glb, sizeof(held_glb));
        held_valid = 1;
    }
    for (unsigned s = 0; s < NUM_SETS; s++) {
        for (unsigned r = 0; r < SET_REGS; r++) {
            exp_set[s][r] = present(s) ? set_regs[r].reset : 0u;
        }
    }
    memset(exp_glb, 0, sizeof(exp_glb));
    exp_glb[G_INFO] = (cfg->lanes << NJ_DMA_REGS__INFO__LANES_bp) |
                      (cfg->queue << NJ_DMA_REGS__INFO__QUEUE_DEPTH_bp) |
                      (cfg->reads << NJ_DMA_REGS__INFO__MAX_READS_bp) |
                      (cfg->writes << NJ_DMA_REGS__INFO__MAX_WRITES_bp);
    exp_glb[G_DATA_WIDTH] = cfg->width;
    exp_glb[G_STATUS] = 0u;
    exp_glb[G_DONE_ID] = DONE_ID_RESET;
    exp_glb[G_NEXT_ID] = 0u;
    exp_glb[G_ABORT] = NJ_DMA_REGS__ABORT__ID_reset;
    for (unsigned e = 0; e < XFER_ENTRIES; e++) {
        exp_glb[G_XFER + e] =
            (NJ_DMA_REGS__XFER_STATUSX__SEQ_reset << NJ_DMA_REGS__XFER_STATUSX__SEQ_bp) |
            (NJ_DMA_REGS__XFER_STATUSX__STATE_reset << NJ_DMA_REGS__XFER_STATUSX__STATE_bp) |
            (NJ_DMA_REGS__XFER_STATUSX__CAUSE_reset << NJ_DMA_REGS__XFER_STATUSX__CAUSE_bp);
    }
}

static unsigned check_set(unsigned s)
{
    char where[64];
    for (unsigned r = 0; r < SET_REGS; r++) {
        uint32_t v;
        snprintf(where, sizeof(where), "set %u %s", s, set_regs[r].name);
        v = rd(set_off(s, r), where);
        if (v != exp_set[s][r]) {
            mismatch(where, v, exp_set[s][r], &held_set[s][r]);
        }
    }
    return SET_REGS;
}

static unsigned check_globals(void)
{
    char where[64];
    for (unsigned g = 0; g < GLB_REGS; g++) {
        uint32_t v;
        glb_name(g, where, sizeof(where));
        v = rd(glb_off(g), where);
        if (v != exp_glb[g]) {
            mismatch(where, v, exp_glb[g], &held_glb[g]);
        }
    }
    return GLB_REGS;
}

static void check_begin(const char *label)
{
    n_label = label;
    n_bad = 0;
}

static unsigned check_end(unsigned n)
{
    char msg[200];
    printf("HOST: %s: %u registers checked, %u differ\n", n_label, n, n_bad);
    snprintf(msg, sizeof(msg), "%s: %u of %u registers differ from the expected values", n_label,
             n_bad, n);
    if (n_bad > 0) {
        check(0, msg);
    }
    return n;
}

/* Every register of the block against the expected values; returns the count checked. */
static unsigned check_all(const char *label)
{
    unsigned n;
    check_begin(label);
    n = check_globals();
    for (unsigned s = 0; s < NUM_SETS; s++) {
        n += check_set(s);
    }
    return check_end(n);
}

/* A seeded random value of writable register r that differs from its reset value within
 * the field (non-zero; REPS not 1; IRQ_ENABLE not 0). */
static uint32_t rnd_value(unsigned r)
{
    uint32_t v;
    do {
        v = rnd();
    } while ((v & set_regs[r].mask) == 0 || (v & set_regs[r].mask) == set_regs[r].reset);
    return v;
}

/* Random values into the writable words of sets lo to hi; returns the writes. */
static unsigned fill_random(unsigned lo, unsigned hi)
{
    char where[64];
    unsigned n = 0;
    for (unsigned s = lo; s <= hi; s++) {
        for (unsigned r = 0; r < WRITABLE_REGS; r++) {
            uint32_t v = rnd_value(r);
            snprintf(where, sizeof(where), "set %u %s", s, set_regs[r].name);
            wr(set_off(s, r), v, where);
            if (present(s)) {
                exp_set[s][r] = v & set_regs[r].mask;
            }
            n++;
        }
    }
    return n;
}

/* Stages descriptor d with irq_enable in present set s. */
static void stage(unsigned s, const nj_dma_desc_t *d, uint32_t irq_enable)
{
    const uint32_t w[WRITABLE_REGS] = {d->src,
                                       d->dst,
                                       d->len,
                                       d->reps1,
                                       (uint32_t)d->src_stride1,
                                       (uint32_t)d->dst_stride1,
                                       d->reps2,
                                       (uint32_t)d->src_stride2,
                                       (uint32_t)d->dst_stride2,
                                       irq_enable};
    char where[64];
    for (unsigned r = 0; r < WRITABLE_REGS; r++) {
        snprintf(where, sizeof(where), "set %u %s", s, set_regs[r].name);
        wr(set_off(s, r), w[r], where);
        exp_set[s][r] = w[r] & set_regs[r].mask;
    }
}

/* Reads LAUNCH of set s: the next sequence number is expected. */
static uint32_t launch(unsigned s)
{
    char msg[160];
    const uint32_t want = exp_glb[G_NEXT_ID];
    uint32_t id;
    snprintf(msg, sizeof(msg), "set %u LAUNCH", s);
    id = rd(launch_off(s), msg);
    snprintf(msg, sizeof(msg), "launch from set %u returned 0x%08x, expected the ID %u", s, id,
             want);
    check(id == want, msg);
    exp_set[s][R_LAST_ID] = id;
    exp_glb[G_NEXT_ID] = (want + 1u) & SEQ_MASK;
    return id & SEQ_MASK;
}

/* Transfer id of set s completed with cause (0: done): its effects on the registers. */
static void completed(unsigned s, uint32_t id, uint32_t cause)
{
    exp_glb[G_XFER + id % XFER_ENTRIES] =
        id | ((cause ? (uint32_t)NJ_DMA_FAILED : (uint32_t)NJ_DMA_DONE)
              << NJ_DMA_REGS__XFER_STATUSX__STATE_bp) |
        (cause << NJ_DMA_REGS__XFER_STATUSX__CAUSE_bp);
    exp_glb[G_DONE_ID] = id;
    exp_set[s][R_IRQ_STATUS] |= IRQ_DONE | (cause ? IRQ_ERR : 0u);
}

static void wait_id(uint32_t id, nj_status_t want, const char *what)
{
    char msg[160];
    nj_status_t st = nj_dma_wait(c, id, WAIT_POLLS);
    snprintf(msg, sizeof(msg), "%s (ID %u): %s, expected %s", what, id, nj_dma_strerror(st),
             nj_dma_strerror(want));
    check(st == want, msg);
}

/* The per-set transfer of present hart set s: 2 planes of 2 rows from src_pat to the DMA
 * port, every descriptor word away from its reset value. */
static void desc_set(nj_dma_desc_t *d, unsigned s)
{
    nj_dma_desc_1d(d, EXT_SETS + 0x1000u * s + 1u, NJ_SYM_src_pat + 8u * s, 16u + s);
    d->reps1 = 2;
    d->src_stride1 = 32;
    d->dst_stride1 = 48;
    d->reps2 = 2;
    d->src_stride2 = 64;
    d->dst_stride2 = 160;
}

/* The long transfer: 8 planes of 32 rows of 64 bytes from src_pat (each plane reads all of
 * it) to the DMA port at an odd offset, one plane per 4 KiB. */
static void desc_long(nj_dma_desc_t *d)
{
    nj_dma_desc_1d(d, EXT_LONG + 3u, NJ_SYM_src_pat, 64u);
    d->reps1 = 32;
    d->src_stride1 = 64;
    d->dst_stride1 = 128;
    d->reps2 = 8;
    d->src_stride2 = 0;
    d->dst_stride2 = 0x1000;
}

/* The AXI-to-TCDM transfer: 32 rows of 64 bytes, 256 bytes apart at the DMA port, into
 * dst_rows + 2 back to back. */
static void desc_rows(nj_dma_desc_t *d)
{
    nj_dma_desc_1d(d, NJ_SYM_dst_rows + 2u, EXT_ROWS + 5u, 64u);
    d->reps1 = 32;
    d->src_stride1 = 256;
    d->dst_stride1 = 64;
}

/* The image and src_pat's pattern (after every reset: the cluster reset reinitializes the
 * TCDM, and both resets cut transfers into dst_rows). */
static void load_all(void)
{
    check(nj_load(c, env->image, env->image_len) == NJ_OK, "image load");
    check(nj_write_block(c, NJ_SYM_src_pat - env->cluster_base, pattern, SRC_BYTES) == NJ_OK,
          "src_pat write");
}

static void reopen(const char *after)
{
    char msg[160];
    nj_close(c);
    c = host_open(env);
    snprintf(msg, sizeof(msg), "driver not opened again after %s", after);
    check(c != NULL, msg);
}

/* Step 2 (and the first half of step 4): every register away from its reset value and the
 * DMA busy. Returns the registers read back and checked; *writes the words written. */
static unsigned disturb(const char *label, unsigned *writes)
{
    char l1[96];
    char l2[96];
    char l3[96];
    nj_dma_desc_t d;
    uint32_t ids[NUM_SETS];
    uint32_t status;
    unsigned n = 0;
    unsigned w = 0;
    uint64_t open = 0;

    held_valid = 0;
    /* Transfers from every present set, launched by the host; IDs from 0 after reset. */
    nj_dma_desc_1d(&d, EXT_ERR, NJ_SYM_src_pat, 8u);
    stage(HOST_SET, &d, IRQ_BITS);
    w += WRITABLE_REGS;
    ids[HOST_SET] = launch(HOST_SET);
    wait_id(ids[HOST_SET], NJ_ERR_DMA_WR_SLVERR, "host set's transfer into the SLVERR range");
    completed(HOST_SET, ids[HOST_SET], CAUSE_WR_SLVERR);
    for (unsigned s = 0; s < cfg->harts; s++) {
        desc_set(&d, s);
        stage(s, &d, (s & 1u) ? IRQ_BITS : IRQ_DONE);
        w += WRITABLE_REGS;
        ids[s] = launch(s);
    }
    wait_id(ids[cfg->harts - 1u], NJ_OK, "last hart set's transfer");
    for (unsigned s = 0; s < cfg->harts; s++) {
        completed(s, ids[s], 0u);
    }
    snprintf(l1, sizeof(l1), "%s: after a transfer from each present set", label);
    n += check_all(l1);

    /* Random values in all nine sets; absent sets refuse a launch as zero length. */
    w += fill_random(0, NUM_SETS - 1u);
    for (unsigned s = cfg->harts; s < HOST_SET; s++) {
        char msg[160];
        uint32_t v;
        snprintf(msg, sizeof(msg), "set %u LAUNCH", s);
        v = rd(launch_off(s), msg);
        snprintf(msg, sizeof(msg), "launch from absent set %u returned 0x%08x, expected 0x81000000",
                 s, v);
        check(v == 0x81000000u, msg);
    }
    snprintf(l2, sizeof(l2), "%s: random values in all nine sets", label);
    check_begin(l2);
    for (unsigned s = 0; s < NUM_SETS; s++) {
        n += check_set(s);
    }
    n += check_globals();
    check_end(NUM_SETS * SET_REGS + GLB_REGS);

    /* Traffic for the reset: the long transfer, the AXI-to-TCDM one queued behind it. */
    desc_long(&d);
    stage(HOST_SET, &d, IRQ_DONE);
    ids[0] = launch(HOST_SET);
    desc_rows(&d);
    stage(HOST_SET, &d, IRQ_BITS);
    ids[1] = launch(HOST_SET);
    w += 2u * WRITABLE_REGS + fill_random(HOST_SET, HOST_SET);
    snprintf(l3, sizeof(l3), "%s: host set rewritten with transfers %u and %u in flight", label,
             ids[0], ids[1]);
    check_begin(l3);
    n += check_end(check_set(HOST_SET));
    status = rd(glb_off(G_STATUS), "STATUS");
    if (design_runs()) {
        unsigned resp = 0;
        char msg[160];
        open = env->access(NJ_HOST_MEM_QUERY, 0, (NJ_MEM_Q_OPEN << 1) | NJ_MEM_DMA, 0, &resp);
        snprintf(msg, sizeof(msg), "%s: STATUS 0x%08x and %llu DMA-port requests open: no "
                 "transfer in flight at the reset", label, status, (unsigned long long)open);
        check((status & NJ_DMA_REGS__STATUS__BUSY_bm) != 0 && open > 0, msg);
    }
    printf("HOST: %s: %u words written, %u read back; at the reset STATUS 0x%08x, %llu "
           "DMA-port requests open\n", label, w, n, status, (unsigned long long)open);
    *writes = w;
    return n;
}

/* Step 5: transfers after the resets, with their data. */
static unsigned final_transfers(const char *label)
{
    static uint8_t buf[2112];
    char msg[200];
    nj_dma_desc_t d;
    uint32_t id_final;
    uint32_t id_long;
    uint32_t id_rows;
    unsigned bad = 0;
    unsigned n;

    nj_dma_desc_1d(&d, NJ_SYM_dst_final + 1u, EXT_FINAL + 7u, 200u);
    d.reps1 = 2;
    d.src_stride1 = 0x100;
    d.dst_stride1 = 208;
    stage(0, &d, IRQ_DONE);
    id_final = launch(0);
    desc_long(&d);
    stage(HOST_SET, &d, IRQ_DONE);
    id_long = launch(HOST_SET);
    desc_rows(&d);
    stage(HOST_SET, &d, IRQ_DONE);
    id_rows = launch(HOST_SET);
    wait_id(id_rows, NJ_OK, "AXI-to-TCDM transfer after the resets");
    completed(0, id_final, 0u);
    completed(HOST_SET, id_long, 0u);
    completed(HOST_SET, id_rows, 0u);
    n = check_all(label);

    /* dst_final: two rows of 200 fill bytes at offsets 1 and 209, the image's bytes around. */
    check(nj_read_block(c, NJ_SYM_dst_final - env->cluster_base, buf, FINAL_BYTES) == NJ_OK,
          "dst_final read");
    for (uint32_t i = 0; i < FINAL_BYTES; i++) {
        uint32_t row = (i >= 1u) ? (i - 1u) / 208u : 2u;
        uint32_t k = (i >= 1u) ? (i - 1u) % 208u : 0u;
        uint8_t want = (i == 0) ? 1u : 0u;
        if (row < 2u && k < 200u) {
            want = fill_byte(EXT_FINAL + 7u + 0x100u * row + k);
        }
        if (buf[i] != want && bad++ == 0) {
            snprintf(msg, sizeof(msg), "dst_final[%u] = 0x%02x, expected 0x%02x", i, buf[i], want);
            check(0, msg);
        }
    }
    /* dst_rows: 32 rows of 64 fill bytes from offset 2, the image's bytes around. */
    check(nj_read_block(c, NJ_SYM_dst_rows - env->cluster_base, buf, sizeof(buf)) == NJ_OK,
          "dst_rows read");
    for (uint32_t i = 0; i < sizeof(buf); i++) {
        uint8_t want = (i == 0) ? 1u : 0u;
        if (i >= 2u && i < 2u + 32u * 64u) {
            want = fill_byte(EXT_ROWS + 5u + 256u * ((i - 2u) / 64u) + (i - 2u) % 64u);
        }
        if (buf[i] != want && bad++ == 0) {
            snprintf(msg, sizeof(msg), "dst_rows[%u] = 0x%02x, expected 0x%02x", i, buf[i], want);
            check(0, msg);
        }
    }
    /* The long transfer's AXI destination: the first row of every plane and the last row of
     * the last, from the memory model. */
    if (design_runs()) {
        for (uint32_t r = 0; r <= 8u; r++) {
            const uint32_t plane = (r < 8u) ? r : 7u;
            const uint32_t row = (r < 8u) ? 0u : 31u;
            const uint32_t base = EXT_LONG + 3u + 0x1000u * plane + 128u * row;
            for (uint32_t k = 0; k < 64u; k++) {
                unsigned resp = 0;
                uint64_t word = env->access(NJ_HOST_MEM_QUERY, base + k,
                                            (NJ_MEM_Q_WORD << 1) | NJ_MEM_DMA, 0, &resp);
                uint8_t got = (uint8_t)word;
                uint8_t want = pattern[64u * row + k];
                if (got != want && bad++ == 0) {
                    snprintf(msg, sizeof(msg), "DMA port 0x%08x = 0x%02x, expected src_pat[%u] "
                             "= 0x%02x", base + k, got, 64u * row + k, want);
                    check(0, msg);
                }
            }
        }
    }
    printf("HOST: %s: transfers %u (hart 0's set), %u and %u (host set) done, %u bytes "
           "differ\n", label, id_final, id_long, id_rows, bad);
    return n;
}

int nj_host_main(const nj_host_env_t *e)
{
    unsigned n1;
    unsigned n2;
    unsigned w2;
    unsigned n3;
    unsigned n4 = 0;
    unsigned w4 = 0;
    unsigned n5;
    unsigned resp = 0;
    uint64_t t0;
    uint64_t t_reset = 0;
    uint64_t t_set = 0;
    uint64_t t_clear = 0;
    uint64_t t_release = 0;
    const char *unit = design_runs() ? "cluster cycles" : "model steps";
    char msg[160];

    env = e;
    c = host_open(env);
    if (c == NULL) {
        return 1;
    }
    cfg = &cfgs[env->cfg_sel ? 1 : 0];
    snprintf(msg, sizeof(msg), "NUM_HARTS %u, the configuration has %u", nj_num_harts(c),
             cfg->harts);
    check(nj_num_harts(c) == cfg->harts, msg);
    rng = (uint32_t)env->access(NJ_HOST_RANDOM, 0, 0, 0, &resp) ^ 0x6d2b79f5u;
    if (rng == 0) {
        rng = 1;
    }
    printf("HOST: random values from 0x%08x\n", rng);
    for (uint32_t i = 0; i < SRC_BYTES; i++) {
        pattern[i] = (uint8_t)((i * 37u + 11u) ^ (i >> 5));
    }

    /* 1. Power-on, before any access to the DMA window. */
    expect_reset(0);
    n1 = check_all("step 1 (power-on)");
    load_all();

    /* 2 and 3. Every register moved, transfers in flight, then the cluster reset. */
    n2 = disturb("step 2", &w2);
    t0 = now_cycles();
    env->access(NJ_HOST_RESET, RESET_CYCLES, 0, 0, &resp);
    t_reset = now_cycles() - t0;
    printf("HOST: cluster reset: %u SoC cycles asserted, %llu %s for the request (assertion, "
           "release, synchronizers)\n", RESET_CYCLES, (unsigned long long)t_reset, unit);
    reopen("the cluster reset");
    if (c == NULL) {
        return 1;
    }
    expect_reset(1);
    n3 = check_all("step 3 (after the cluster reset)");
    load_all();

    /* 4. The same with ndmreset (debug module: the stand-alone model has none). */
    if (design_runs()) {
        debug_init();
        n4 = disturb("step 4", &w4);
        ndmreset_pulse_host(NDM_GAP, &t_set, &t_clear);
        t_release = wait_release(RELEASE_POLLS);
        printf("HOST: ndmreset: written 1 at cycle %llu, 0 %llu cycles later, "
               "ndmresetpending seen clear %llu cycles after the write of 1\n",
               (unsigned long long)t_set, (unsigned long long)(t_clear - t_set),
               (unsigned long long)(t_release ? t_release - t_set : 0));
        reopen("ndmreset");
        if (c == NULL) {
            return 1;
        }
        expect_reset(1);
        n4 += check_all("step 4 (after ndmreset)");
        load_all();
    } else {
        printf("HOST: step 4 skipped: no debug module without a design\n");
    }

    /* 5. The block works after the resets. */
    n5 = final_transfers("step 5 (transfers after the resets)");

    printf("HOST: registers checked: step 1 %u, step 2 %u (%u written), step 3 %u, step 4 %u "
           "(%u written), step 5 %u\n", n1, n2, w2, n3, n4, w4, n5);
    printf("HOST: reset cycles: cluster reset %llu %s, ndmreset %llu cycles to "
           "ndmresetpending clear\n", (unsigned long long)t_reset, unit,
           (unsigned long long)(t_release ? t_release - t_set : 0));
    nj_close(c);
    return g_failed;
}
