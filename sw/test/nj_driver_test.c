/*
 * nj_driver_test.c: host-side test of the driver's argument checks and register accesses,
 * over a fake register-access back end (a 1 MiB array standing for the cluster window that
 * logs every access). Prints "TEST PASSED" and exits 0, or names each failed check.
 * The DMA calls (nj_dma.h) run against the same array: the test writes the values the DMA
 * would return (LAUNCH, XFER_STATUS, NEXT_ID) and checks the offsets and values the calls
 * write and the status they derive, with offsets from the DMA chapter's register map.
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nj_ctrl_regs.h"
#include "nj_dma.h"
#include "nj_driver.h"

#define REG(member) (NJ_CTRL_OFFSET + (uint32_t)offsetof(nj_ctrl_regs_t, member))

typedef struct {
    uint8_t mem[NJ_WINDOW_BYTES];
    unsigned reads;
    unsigned writes;
    unsigned block_writes;
    uint32_t last_write_offset;
    uint32_t last_write_value;
    int irq_pending; /* wait_irq answers NJ_OK when set, NJ_ERR_TIMEOUT otherwise */
    uint64_t last_timeout;
} fake_t;

static fake_t fake;
static int failures;

static void expect(int cond, const char *what)
{
    if (!cond) {
        printf("FAILED: %s\n", what);
        failures++;
    }
}

static uint32_t peek(uint32_t offset)
{
    uint32_t v;
    memcpy(&v, &fake.mem[offset], 4);
    return v;
}

static void poke(uint32_t offset, uint32_t v)
{
    memcpy(&fake.mem[offset], &v, 4);
}

static nj_status_t fake_read32(void *ctx, uint32_t offset, uint32_t *value)
{
    fake_t *f = ctx;
    f->reads++;
    *value = peek(offset);
    return NJ_OK;
}

static nj_status_t fake_write32(void *ctx, uint32_t offset, uint32_t value)
{
    fake_t *f = ctx;
    f->writes++;
    f->last_write_offset = offset;
    f->last_write_value = value;
    poke(offset, value);
    return NJ_OK;
}

static nj_status_t fake_read_block(void *ctx, uint32_t offset, void *dst, size_t len)
{
    fake_t *f = ctx;
    memcpy(dst, &f->mem[offset], len);
    return NJ_OK;
}

static nj_status_t fake_write_block(void *ctx, uint32_t offset, const void *src, size_t len)
{
    fake_t *f = ctx;
    f->block_writes++;
    memcpy(&f->mem[offset], src, len);
    return NJ_OK;
}

static nj_status_t fake_write_burst(void *ctx, uint32_t offset, const void *src, size_t len)
{
    fake_t *f = ctx;
    f->block_writes++;
    memcpy(&f->mem[offset], src, len);
    return NJ_OK;
}

static nj_status_t fake_wait_irq(void *ctx, nj_irq_t line, uint64_t timeout)
{
    fake_t *f = ctx;
    (void)line;
    f->last_timeout = timeout;
    return f->irq_pending ? NJ_OK : NJ_ERR_TIMEOUT;
}

static const nj_ral_t fake_ral = {
    &fake, fake_read32, fake_write32, fake_read_block, fake_write_block, fake_wait_irq, NULL,
    fake_write_burst,
};

/* Q-channel hook: records the operation and answers with qch_answer. */
static int qch_calls;
static nj_qch_op_t qch_last_op;
static nj_status_t qch_answer;

static nj_status_t fake_qchannel(void *ctx, nj_qch_op_t op, uint64_t timeout)
{
    (void)ctx;
    (void)timeout;
    qch_calls++;
    qch_last_op = op;
    return qch_answer;
}

static void reset_counts(void)
{
    fake.reads = 0;
    fake.writes = 0;
    fake.block_writes = 0;
}

static size_t put_le32(uint8_t *p, uint32_t v)
{
    p[0] = (uint8_t)v;
    p[1] = (uint8_t)(v >> 8);
    p[2] = (uint8_t)(v >> 16);
    p[3] = (uint8_t)(v >> 24);
    return 4;
}

static void test_open(void)
{
    nj_status_t st = NJ_OK;
    nj_ral_t broken = fake_ral;
    broken.wait_irq = NULL;
    expect(nj_open_ral(NULL, &st) == NULL && st == NJ_ERR_ARG, "open with NULL back end");
    expect(nj_open_ral(&broken, &st) == NULL && st == NJ_ERR_ARG, "open with missing function");
    poke(REG(VERSION), 0x00020000u);
    expect(nj_open_ral(&fake_ral, &st) == NULL && st == NJ_ERR_VERSION, "open with version 2");
    poke(REG(VERSION), 0x00010000u);
    expect(nj_open(0x12345u) == NULL, "open at an unaligned base");
}

static void test_wake(nj_t *c)
{
    reset_counts();
    expect(nj_wake(NULL, 1) == NJ_ERR_ARG, "wake with NULL handle");
    expect(nj_wake(c, 0) == NJ_ERR_EMPTY_MASK, "wake with empty mask");
    expect(nj_wake(c, 0x4) == NJ_ERR_NO_SUCH_HART, "wake of hart 2 of 2");
    expect(nj_wake(c, 0x80000000u) == NJ_ERR_NO_SUCH_HART, "wake of hart 31");
    expect(fake.writes == 0, "failed wakes write nothing");
    expect(nj_wake(c, 0x3) == NJ_OK, "wake harts 0 and 1");
    expect(fake.writes == 1 && fake.last_write_offset == REG(WAKE) &&
               fake.last_write_value == 0x3,
           "wake writes the mask to WAKE");
    expect(REG(WAKE) == 0x80044u, "WAKE at control offset 0x044");
    expect(nj_set_boot_addr(c, 0x10000002u) == NJ_ERR_ARG, "misaligned boot address");
    expect(nj_set_boot_addr(c, 0x10000100u) == NJ_OK && fake.last_write_offset == REG(BOOT_ADDR),
           "boot address");
}

static void test_load(nj_t *c)
{
    static uint8_t img[64];
    size_t n = 0;
    uint8_t data[5] = {1, 2, 3, 4, 5};
    n += put_le32(img + n, NJ_IMAGE_MAGIC);
    n += put_le32(img + n, 2);
    n += put_le32(img + n, 0x100);
    n += put_le32(img + n, 5);
    memcpy(img + n, data, 5);
    n += 8;
    n += put_le32(img + n, 0x7ffc);
    n += put_le32(img + n, 4);
    n += put_le32(img + n, 0xdeadbeefu);

    reset_counts();
    expect(nj_load(c, NULL, n) == NJ_ERR_ARG, "load of NULL image");
    expect(nj_load(c, img, 7) == NJ_ERR_ARG, "load of a truncated header");
    expect(nj_load(c, img, n - 1) == NJ_ERR_ARG, "load of a truncated section");
    img[0] ^= 1;
    expect(nj_load(c, img, n) == NJ_ERR_ARG, "load with a bad magic");
    img[0] ^= 1;
    put_le32(img + 24, 0x7ffd); /* second section now ends one byte past 32 KiB */
    expect(nj_load(c, img, n) == NJ_ERR_IMAGE_RANGE, "load of a section past TCDM");
    expect(fake.block_writes == 0, "a rejected image writes nothing");
    put_le32(img + 24, 0x7ffc);
    expect(nj_load(c, img, n) == NJ_OK, "load of a valid image");
    expect(fake.block_writes == 2 && memcmp(&fake.mem[0x100], data, 5) == 0 &&
               peek(0x7ffc) == 0xdeadbeefu,
           "image sections written at their TCDM offsets");
    expect(nj_load_at(c, 0x8000, data, 1) == NJ_ERR_IMAGE_RANGE, "load_at past TCDM");
    expect(nj_load_at(c, 0xffffffffu, data, 2) == NJ_ERR_IMAGE_RANGE, "load_at wrapping offset");
    expect(nj_load_at(c, 0x7fff, data, 1) == NJ_OK, "load_at of the last byte");
}

static void test_access(nj_t *c)
{
    uint32_t v = 0;
    uint8_t buf[8];
    expect(nj_read32(c, 0x80002, &v) == NJ_ERR_ARG, "misaligned read32");
    expect(nj_write32(c, 0x80001, 0) == NJ_ERR_ARG, "misaligned write32");
    expect(nj_read32(c, NJ_WINDOW_BYTES, &v) == NJ_ERR_ARG, "read32 outside the window");
    expect(nj_read32(c, 0x80000, NULL) == NJ_ERR_ARG, "read32 into NULL");
    expect(nj_read32(c, REG(NUM_HARTS), &v) == NJ_OK && v == 2, "read32 NUM_HARTS");
    expect(nj_read_block(c, NJ_WINDOW_BYTES - 4, buf, 8) == NJ_ERR_ARG, "block past window");
    expect(nj_write_block(c, 0, NULL, 4) == NJ_ERR_ARG, "block write from NULL");
    expect(nj_read_block(c, 0x100, buf, 5) == NJ_OK && buf[4] == 5, "block read");
}

static void test_irq(nj_t *c)
{
    poke(REG(IRQ_ENABLE), 0);
    expect(nj_wait_irq(c, (nj_irq_t)3, 10) == NJ_ERR_ARG, "wait on an unknown line");
    fake.irq_pending = 0;
    expect(nj_wait_irq(c, NJ_IRQ_EOC, 10) == NJ_ERR_TIMEOUT, "wait times out");
    expect(fake.last_timeout == 10, "timeout passed to the back end");
    expect(peek(REG(IRQ_ENABLE)) == 0x1, "wait enables the line");
    fake.irq_pending = 1;
    expect(nj_wait_irq(c, NJ_IRQ_ERR, NJ_WAIT_FOREVER) == NJ_OK, "wait returns when pending");
    expect(peek(REG(IRQ_ENABLE)) == 0x5, "second line enabled, first kept");
    expect(fake.last_write_offset == REG(IRQ_CLEAR) && fake.last_write_value == 0x4,
           "wait clears the line it saw");
}

static void test_perf(nj_t *c)
{
    nj_perf_t p;
    uint32_t stride = REG(PERF_CORE[1]) - REG(PERF_CORE[0]);
    expect(stride == 0x40, "PERF_CORE stride");
    poke(REG(PERF_CTRL), 0x1);
    poke(REG(PERF_CORE[1].INSTRET.LO), 0x89abcdefu);
    poke(REG(PERF_CORE[1].INSTRET.HI), 0x01234567u);
    poke(REG(PERF_CLUSTER.L1_MISS.LO), 7);
    expect(nj_perf_read(c, NULL) == NJ_ERR_ARG, "perf read into NULL");
    expect(nj_perf_read(c, &p) == NJ_OK, "perf read");
    expect(p.num_harts == 2 && p.core[1].instret == 0x0123456789abcdefull && p.l1_miss == 7,
           "perf values");
    expect(peek(REG(PERF_CTRL)) == 0x5, "snapshot requested with enable kept");
    expect(nj_perf_clear(c) == NJ_OK && peek(REG(PERF_CTRL)) == 0x3, "clear with enable kept");
}

static void test_misc(nj_t *c)
{
    uint32_t done = 0;
    uint32_t code = 0;
    poke(REG(EOC[1]), 0x80000022u);
    expect(nj_eoc_read(c, 2, &done, &code) == NJ_ERR_NO_SUCH_HART, "EOC of hart 2 of 2");
    expect(nj_eoc_read(c, 1, &done, &code) == NJ_OK && done == 1 && code == 0x22, "EOC read");
    expect(nj_quiesce(c) == NJ_ERR_NOT_SUPPORTED, "quiesce not supported");
    expect(nj_quiesce(NULL) == NJ_ERR_ARG, "quiesce with NULL handle");
    expect(nj_unquiesce(c) == NJ_ERR_NOT_SUPPORTED, "unquiesce not supported");
    expect(strcmp(nj_strerror(NJ_ERR_BUSY), "cluster busy: quiesce denied") == 0,
           "strerror of a denial");
}

/* DMA window offsets of the DMA chapter: window at 0x8_1000, host staging set 8 at 0x200. */
#define DMA_HOST_SET 0x81200u
#define DMA_LAUNCH (DMA_HOST_SET + 0x30u)
#define DMA_DONE_ID 0x8140cu
#define DMA_NEXT_ID 0x81410u
#define DMA_ABORT 0x81414u
#define DMA_XFER_STATUS 0x81480u

static uint32_t xfer_entry(uint32_t seq, uint32_t state, uint32_t cause)
{
    return seq | (state << 16) | (cause << 24);
}

static void test_dma(nj_t *c)
{
    static const uint32_t stage_off[9] = {0x00, 0x04, 0x08, 0x0c, 0x10, 0x14, 0x18, 0x1c, 0x20};
    nj_dma_desc_t d;
    nj_dma_xfer_t x;
    uint32_t id = 0;
    uint32_t want[9];
    int i;
    nj_dma_desc_1d(&d, 0x10000100u, 0x40000000u, 4096);
    d.reps1 = 0x10000u;
    reset_counts();
    expect(nj_dma_copy(c, &d, &id) == NJ_ERR_ARG && fake.writes == 0 && fake.reads == 0,
           "DMA copy with reps1 above 65535 accesses nothing");
    expect(nj_dma_copy(c, NULL, &id) == NJ_ERR_ARG, "DMA copy of NULL descriptor");
    d.reps1 = 3;
    d.src_stride1 = -64;
    d.dst_stride1 = 0x200;
    d.reps2 = 2;
    d.src_stride2 = 0x1000;
    d.dst_stride2 = -8;
    want[0] = 0x40000000u;
    want[1] = 0x10000100u;
    want[2] = 4096;
    want[3] = 3;
    want[4] = 0xffffffc0u;
    want[5] = 0x200;
    want[6] = 2;
    want[7] = 0x1000;
    want[8] = 0xfffffff8u;
    poke(DMA_LAUNCH, 0x00000123u);
    reset_counts();
    expect(nj_dma_copy(c, &d, &id) == NJ_OK && id == 0x123, "DMA copy accepted, ID returned");
    expect(fake.writes == 9 && fake.reads == 1, "DMA copy: nine staging writes, one launch read");
    for (i = 0; i < 9; i++) {
        expect(peek(DMA_HOST_SET + stage_off[i]) == want[i], "DMA staging register value");
    }
    poke(DMA_LAUNCH, 0x83000000u);
    expect(nj_dma_copy(c, &d, &id) == NJ_ERR_DMA_SIDES, "DMA launch refused with cause 3");
    poke(DMA_LAUNCH, 0x81000000u);
    expect(nj_dma_copy(c, &d, &id) == NJ_ERR_DMA_ZERO_LENGTH, "DMA launch refused with cause 1");

    /* ID 0x123 uses XFER_STATUS entry 3. */
    poke(DMA_NEXT_ID, 0x124);
    poke(DMA_DONE_ID, 0x122);
    poke(DMA_XFER_STATUS + 12, xfer_entry(0x123, 1, 0));
    expect(nj_dma_status(c, 0x123, &x) == NJ_OK && x.state == NJ_DMA_LAUNCHED &&
               x.done_id == 0x122,
           "DMA status of a running transfer");
    reset_counts();
    expect(nj_dma_wait(c, 0x123, 5) == NJ_ERR_TIMEOUT && fake.reads == 6 * 4,
           "DMA wait times out after timeout + 1 polls");
    poke(DMA_XFER_STATUS + 12, xfer_entry(0x123, 2, 0));
    expect(nj_dma_wait(c, 0x123, 0) == NJ_OK, "DMA wait sees done");
    poke(DMA_XFER_STATUS + 12, xfer_entry(0x123, 3, 5));
    expect(nj_dma_wait(c, 0x123, NJ_WAIT_FOREVER) == NJ_ERR_DMA_RD_SLVERR,
           "DMA wait returns the failure cause");
    expect(nj_dma_status(c, 0x124, &x) == NJ_ERR_DMA_NOT_LAUNCHED, "DMA ID not launched yet");
    poke(DMA_NEXT_ID, 0x134);
    poke(DMA_XFER_STATUS + 12, xfer_entry(0x133, 1, 0));
    expect(nj_dma_status(c, 0x123, &x) == NJ_ERR_DMA_STALE, "DMA status entry reused");
    poke(DMA_NEXT_ID, 0x0002);
    poke(DMA_XFER_STATUS + 60, xfer_entry(0xffff, 2, 0));
    expect(nj_dma_wait(c, 0xffff, 0) == NJ_OK, "DMA ID 0xFFFF launched before NEXT_ID wrapped");
    expect(nj_dma_status(c, 0x10000u, &x) == NJ_ERR_ARG, "DMA status of an ID above 0xFFFF");

    expect(nj_dma_abort(c, 0x10000u) == NJ_ERR_ARG, "DMA abort of an ID above 0xFFFF");
    expect(nj_dma_abort(c, 0x123) == NJ_OK && fake.last_write_offset == DMA_ABORT &&
               fake.last_write_value == 0x123,
           "DMA abort writes the ID to ABORT");
    poke(REG(IRQ_ENABLE), 0);
    fake.irq_pending = 0;
    expect(nj_dma_wait_irq(c, 0xffff, 2) == NJ_ERR_TIMEOUT, "DMA interrupt wait times out");
    expect(peek(REG(IRQ_ENABLE)) == 0x2, "DMA interrupt wait enables the DMA line");
    fake.irq_pending = 1;
    expect(nj_dma_wait_irq(c, 0xffff, 2) == NJ_OK, "DMA interrupt wait, then done");
    expect(nj_dma_cause_status(0) == NJ_OK && nj_dma_cause_status(10) == NJ_ERR_DMA_ABORTED,
           "DMA cause to status");
    expect(strcmp(nj_dma_strerror(NJ_ERR_DMA_ABORTED), "DMA transfer aborted by software") == 0 &&
               strcmp(nj_dma_strerror(NJ_ERR_BUSY), nj_strerror(NJ_ERR_BUSY)) == 0,
           "DMA strerror");
}

/* nj_quiesce and nj_unquiesce go to the back end's qchannel hook unchanged. */
static void test_quiesce(void)
{
    nj_status_t st = NJ_ERR_ARG;
    nj_ral_t ral = fake_ral;
    nj_t *c;
    ral.qchannel = fake_qchannel;
    c = nj_open_ral(&ral, &st);
    expect(c != NULL && st == NJ_OK, "open with a Q-channel hook");
    if (c == NULL) {
        return;
    }
    qch_calls = 0;
    qch_answer = NJ_ERR_BUSY;
    expect(nj_quiesce(c) == NJ_ERR_BUSY && qch_last_op == NJ_QCH_QUIESCE, "quiesce denied");
    qch_answer = NJ_OK;
    expect(nj_quiesce(c) == NJ_OK && qch_last_op == NJ_QCH_QUIESCE, "quiesce accepted");
    expect(nj_unquiesce(c) == NJ_OK && qch_last_op == NJ_QCH_RESUME, "unquiesce");
    expect(qch_calls == 3, "one hook call per request");
    expect(nj_unquiesce(NULL) == NJ_ERR_ARG, "unquiesce with NULL handle");
    nj_close(c);
    expect(strcmp(nj_strerror(NJ_ERR_EMPTY_MASK), "empty hart mask") == 0, "strerror");
}

/* The memory-mapped back end over an ordinary 1 MiB aligned buffer. */
static void test_mmio(void)
{
    uint8_t *win = aligned_alloc(NJ_WINDOW_BYTES, NJ_WINDOW_BYTES);
    nj_t *c;
    uint32_t v = 0;
    uint8_t in[7] = {9, 8, 7, 6, 5, 4, 3};
    uint8_t out[7] = {0};
    if (win == NULL) {
        expect(0, "buffer for the memory-mapped back end");
        return;
    }
    memset(win, 0, NJ_WINDOW_BYTES);
    v = 0x00010000u;
    memcpy(win + REG(VERSION), &v, 4);
    v = 8;
    memcpy(win + REG(NUM_HARTS), &v, 4);
    v = 131072;
    memcpy(win + REG(TCDM_BYTES), &v, 4);
    c = nj_open((uintptr_t)win);
    expect(c != NULL && nj_num_harts(c) == 8, "open over the memory-mapped back end");
    if (c != NULL) {
        expect(nj_load_at(c, 0x11, in, 7) == NJ_OK, "mmio unaligned block write");
        expect(nj_read_block(c, 0x11, out, 7) == NJ_OK && memcmp(in, out, 7) == 0,
               "mmio unaligned block read");
        expect(nj_wake(c, 0xff) == NJ_OK, "mmio wake");
        memcpy(&v, win + REG(WAKE), 4);
        expect(v == 0xff, "mmio wake value");
        expect(nj_wait_irq(c, NJ_IRQ_DMA, 3) == NJ_ERR_TIMEOUT, "mmio wait times out");
        v = 0x2;
        memcpy(win + REG(IRQ_STATUS), &v, 4);
        expect(nj_wait_irq(c, NJ_IRQ_DMA, 3) == NJ_OK, "mmio wait sees IRQ_STATUS");
        expect(nj_quiesce(c) == NJ_ERR_NOT_SUPPORTED, "mmio quiesce without a hook");
        nj_close(c);
    }
    {
        nj_ral_t ral;
        nj_ral_mmio_ctx_t ctx;
        nj_status_t st = NJ_ERR_ARG;
        expect(nj_ral_mmio_init(&ral, &ctx, (uintptr_t)win) == NJ_OK, "mmio init");
        expect(nj_ral_mmio_set_qchannel(NULL, fake_qchannel, NULL) == NJ_ERR_ARG,
               "mmio hook with NULL context");
        expect(nj_ral_mmio_set_qchannel(&ctx, fake_qchannel, NULL) == NJ_OK, "mmio hook");
        c = nj_open_ral(&ral, &st);
        qch_answer = NJ_OK;
        qch_calls = 0;
        expect(c != NULL && nj_quiesce(c) == NJ_OK && qch_calls == 1, "mmio quiesce via hook");
        nj_close(c);
    }
    free(win);
}

int main(void)
{
    nj_status_t st = NJ_ERR_ARG;
    nj_t *c;
    poke(REG(VERSION), 0x00010000u);
    poke(REG(NUM_HARTS), 2);
    poke(REG(TCDM_BYTES), 32768);
    test_open();
    c = nj_open_ral(&fake_ral, &st);
    expect(c != NULL && st == NJ_OK, "open over the fake back end");
    if (c != NULL) {
        expect(nj_num_harts(c) == 2 && nj_tcdm_bytes(c) == 32768, "identification");
        test_wake(c);
        test_load(c);
        test_access(c);
        test_irq(c);
        test_perf(c);
        test_misc(c);
        test_dma(c);
        nj_close(c);
    }
    test_quiesce();
    test_mmio();
    if (failures == 0) {
        printf("TEST PASSED\n");
        return 0;
    }
    printf("TEST FAILED: %d checks\n", failures);
    return 1;
}
