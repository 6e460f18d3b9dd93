/*
 * csr_mepc_reset: mepc bits 1:0 read 0 from power-on, before any write (core chapter, CSR
 * table: mepc "bits 1:0 read 0"; privileged specification with IALIGN = 32), on every hart,
 * from the bench's random power-up state (+verilator+rand+reset+2; mepc has no reset).
 *
 *  1. BOOT_ADDR = mepc_entry. Every parked hart is halted (dpc = BOOT_ADDR) and the
 *     debugger reads its mepc with an Access Register command (the same read as a csrrs
 *     with x0): bits 1:0 must be 0. The model takes the value (nj_tb_model_csr; the model's
 *     mepc holds bits 31:2, and its reset contents are not the design's), so the kernel's
 *     own reads are compared in lock step.
 *  2. Every hart is woken and resumed: its first instruction is csrr a0, mepc, then mret
 *     before any write of mepc (kernel.S). The kernel checks bits 1:0 of its read, that the
 *     mret landed on that (aligned) value, and that the landing trapped as an illegal
 *     instruction or an instruction access fault; its EOC code must be 0 on every hart.
 *  3. The host reads the kernel's records: each hart's read equals the debugger's read.
 * Without a design (stand-alone model run) step 1 is left out.
 */
#include <stdint.h>
#include <stdio.h>

#include "../../common/nj_dbg_host.h"
#include "kernel_syms.h"
#include "nj_driver.h"
#include "nj_host_env.h"
#include "nj_ral_dpi.h"

#define MAX_HARTS 8u
#define CSR_MEPC 0x341u
#define EOC_POLLS 4000u

static const char *const kernel_check[] = {"", "bits 1:0 of the kernel's first mepc read",
                                           "mret landed on the value mepc read",
                                           "cause of the trap at the landing address"};

int nj_host_main(const nj_host_env_t *env)
{
    nj_t *c;
    uint32_t harts;
    uint32_t dbg_mepc[MAX_HARTS] = {0};
    uint32_t first[MAX_HARTS];
    uint32_t landed[MAX_HARTS];
    uint32_t cause[MAX_HARTS];
    uint32_t h;
    uint32_t v;
    unsigned odd = 0;
    char what[160];
    const int dmi = nj_tb_dmi_available();
    c = dbg_open_load(env);
    if (c == NULL) {
        return 1;
    }
    harts = nj_num_harts(c);
    dbg_check(harts >= 1 && harts <= MAX_HARTS, "NUM_HARTS");
    if (harts < 1 || harts > MAX_HARTS) {
        nj_close(c);
        return 1;
    }
    dbg_check(nj_set_boot_addr(c, NJ_SYM_mepc_entry) == NJ_OK, "BOOT_ADDR write");
    if (dmi) {
        dbg_init(env);
        for (h = 0; h < harts; h++) {
            snprintf(what, sizeof(what), "hart %u: parked hart halted", h);
            dbg_check(dbg_halt(h) != 0, what);
            v = dbg_rd32(h, CSR_DPC, "dpc read of the parked hart");
            snprintf(what, sizeof(what), "hart %u: dpc of the halted parked hart (BOOT_ADDR)", h);
            dbg_checkv(v == NJ_SYM_mepc_entry, what, v, NJ_SYM_mepc_entry);
            dbg_mepc[h] = dbg_rd32(h, CSR_MEPC, "mepc read (Access Register)");
            printf("HOST: hart %u: mepc before any write 0x%08x (debugger read)\n", h, dbg_mepc[h]);
            if (dbg_mepc[h] & 3u) {
                odd++;
            }
            snprintf(what, sizeof(what), "hart %u: mepc bits 1:0 before any write (debugger read)",
                     h);
            dbg_checkv((dbg_mepc[h] & 3u) == 0u, what, dbg_mepc[h], dbg_mepc[h] & ~3u);
            nj_tb_model_csr(h, CSR_MEPC, dbg_mepc[h]);
        }
    }
    dbg_check(nj_wake(c, (1u << harts) - 1u) == NJ_OK, "wake of every hart");
    if (dmi) {
        for (h = 0; h < harts; h++) {
            dbg_resume(h);
        }
    }
    for (h = 0; h < harts; h++) {
        uint32_t done = 0;
        uint32_t code = 0;
        for (unsigned n = 0; n < EOC_POLLS && !done; n++) {
            dbg_check(nj_eoc_read(c, h, &done, &code) == NJ_OK, "EOC read");
            if (!done) {
                dbg_delay(50);
            }
        }
        snprintf(what, sizeof(what), "hart %u: EOC reported", h);
        dbg_check(done, what);
        if (done && code != 0) {
            snprintf(what, sizeof(what), "hart %u: kernel check failed (%s)", h,
                     code < 4 ? kernel_check[code] : "trap in the kernel");
            dbg_checkv(0, what, code, 0);
        }
    }
    dbg_check(nj_read_block(c, NJ_SYM_mepc_first - NJ_SYM__start, first, 4 * harts) == NJ_OK,
              "mepc_first read");
    dbg_check(nj_read_block(c, NJ_SYM_mepc_landed - NJ_SYM__start, landed, 4 * harts) == NJ_OK,
              "mepc_landed read");
    dbg_check(nj_read_block(c, NJ_SYM_mepc_cause - NJ_SYM__start, cause, 4 * harts) == NJ_OK,
              "mepc_cause read");
    for (h = 0; h < harts; h++) {
        printf("HOST: hart %u: csrr mepc 0x%08x, mret landed at 0x%08x, mcause %u\n", h, first[h],
               landed[h], cause[h]);
        snprintf(what, sizeof(what), "hart %u: mepc bits 1:0 of the first instruction's read", h);
        dbg_checkv((first[h] & 3u) == 0u, what, first[h], first[h] & ~3u);
        snprintf(what, sizeof(what), "hart %u: mret target (mepc before any write)", h);
        dbg_checkv(landed[h] == first[h], what, landed[h], first[h]);
        if (dmi) {
            snprintf(what, sizeof(what), "hart %u: kernel's mepc read against the debugger's", h);
            dbg_checkv(first[h] == dbg_mepc[h], what, first[h], dbg_mepc[h]);
        }
    }
    if (dmi) {
        printf("HOST: %u of %u harts read mepc with bits 1:0 not zero\n", odd, harts);
    }
    nj_close(c);
    return dbg_failed;
}
