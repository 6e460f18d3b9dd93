/* Test-bench calls of host programs for the Debug Module Interface (not part of the driver
 * library sw/): each call posts one request to the host mailbox; the test bench's DMI agent
 * (dv/agents/dmi/nj_dmi_agent.sv) performs the DMI access with the handshake of nj_cluster's
 * dmi_* ports and completes it. Register addresses and fields: doc/debug.rst.
 *
 *   nj_tb_dmi_read(addr, &v)   DMI read; 0 on success (response code 0), else the code
 *   nj_tb_dmi_write(addr, v)   DMI write
 *   nj_tb_model_gpr(h, r, v)   the model's hart h adopts GPR value v (after an abstract
 *   nj_tb_model_fpr(h, r, v)   write that completed without cmderr), FPR likewise
 *   nj_tb_model_pc(h, pc)      the model's hart h continues at pc (a dpc write)
 *   nj_tb_model_csr(h, a, v)   the model's hart h performs the CSR write of v to a
 *   nj_tb_model_csr_check(h, a, v)  the model compares v, read by the debugger from debug
 *                              register a (dcsr, dpc, dscratch0) of hart h, with its own
 *                              value (a difference is a scoreboard error)
 *   nj_tb_model_halt(h)        the model follows a halt of hart h (an aborted FREP loop);
 *                              returns the FP instructions the halt discarded
 *   nj_tb_dmi_seq(n, a, w, d)  n (2, 3) DMI accesses back to back (NJ_HOST_DMI_SEQ)
 *   nj_tb_dmi_post(a, v, d)    DMI write issued in the background after d SoC cycles
 *   nj_tb_dmi_post_on_ar(r, a, v, d)  DMI write of v to a, issued in the background d SoC
 *                              cycles after the narrow master's next AR handshake at r
 *   nj_tb_ar_watch(i)          cluster cycle of that AR (0), of the write's completion (1),
 *                              of the burst's last R beat (2); 0 while not yet seen
 *   nj_tb_dmi_available()      0 when no design runs (stand-alone model run)
 */
#ifndef NJ_TB_DMI_H
#define NJ_TB_DMI_H

#include <stdint.h>
#include <stdlib.h>

#include "nj_host_env.h"

/* Debug module registers (DMI addresses). */
#define NJ_DM_DATA0 0x04u
#define NJ_DM_DATA1 0x05u
#define NJ_DM_DMCONTROL 0x10u
#define NJ_DM_DMSTATUS 0x11u
#define NJ_DM_HARTINFO 0x12u
#define NJ_DM_ABSTRACTCS 0x16u
#define NJ_DM_COMMAND 0x17u
#define NJ_DM_HALTSUM0 0x40u

/* dmcontrol fields */
#define NJ_DMC_HALTREQ (1u << 31)
#define NJ_DMC_RESUMEREQ (1u << 30)
#define NJ_DMC_ACKHAVERESET (1u << 28)
#define NJ_DMC_HARTSEL(h) (((uint32_t)(h) & 0x3ffu) << 16)
#define NJ_DMC_NDMRESET (1u << 1)
#define NJ_DMC_DMACTIVE (1u << 0)

/* dmstatus fields */
#define NJ_DMS_ALLRESUMEACK (1u << 17)
#define NJ_DMS_ALLNONEXISTENT (1u << 15)
#define NJ_DMS_ALLRUNNING (1u << 11)
#define NJ_DMS_ALLHALTED (1u << 9)
#define NJ_DMS_ANYHAVERESET (1u << 18)

/* abstractcs fields */
#define NJ_ACS_BUSY (1u << 12)
#define NJ_ACS_CMDERR(v) (((v) >> 8) & 7u)
#define NJ_ACS_CMDERR_W1C (7u << 8)

/* command: Access Register */
#define NJ_CMD_AARSIZE(s) (((uint32_t)(s) & 7u) << 20)
#define NJ_CMD_TRANSFER (1u << 17)
#define NJ_CMD_WRITE (1u << 16)
#define NJ_CMD_REG_CSR(a) ((uint32_t)(a) & 0xfffu)
#define NJ_CMD_REG_GPR(r) (0x1000u + ((uint32_t)(r) & 31u))
#define NJ_CMD_REG_FPR(r) (0x1020u + ((uint32_t)(r) & 31u))

static inline int nj_tb_dmi_available(void)
{
    return getenv("NJ_MODEL_STANDALONE") == NULL;
}

static inline int nj_tb_dmi_read(uint32_t addr, uint32_t *value)
{
    unsigned resp = 0;
    *value = (uint32_t)nj_host_env->access(NJ_HOST_DMI_READ, addr, 4, 0, &resp);
    return (int)resp;
}

static inline int nj_tb_dmi_write(uint32_t addr, uint32_t value)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_DMI_WRITE, addr, 4, value, &resp);
    return (int)resp;
}

static inline void nj_tb_model_gpr(unsigned hart, unsigned reg, uint32_t value)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_MODEL_GPR, (hart << 8) | (reg & 31u), 4, value, &resp);
}

static inline void nj_tb_model_fpr(unsigned hart, unsigned reg, uint64_t value)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_MODEL_FPR, (hart << 8) | (reg & 31u), 8, value, &resp);
}

static inline void nj_tb_model_pc(unsigned hart, uint32_t pc)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_MODEL_PC, hart, 4, pc, &resp);
}

static inline void nj_tb_model_csr(unsigned hart, uint32_t csr, uint32_t value)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_MODEL_CSR, (hart << 12) | (csr & 0xfffu), 4, value, &resp);
}

/* The check request is NJ_HOST_MODEL_CSR with bit 4 of the hart field set. */
#define NJ_TB_MODEL_CSR_CHECK 0x10u

static inline void nj_tb_model_csr_check(unsigned hart, uint32_t csr, uint32_t value)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_MODEL_CSR, ((hart | NJ_TB_MODEL_CSR_CHECK) << 12) | (csr & 0xfffu),
                        4, value, &resp);
}

static inline uint64_t nj_tb_model_halt(unsigned hart)
{
    unsigned resp = 0;
    return nj_host_env->access(NJ_HOST_MODEL_HALT, hart, 4, 0, &resp);
}

/* Back-to-back DMI accesses: addr[i] with write[i]; the first write takes d0, the others
 * d1. Returns the last access's read data; *resp the OR of the response codes. */
static inline uint32_t nj_tb_dmi_seq(unsigned n, const uint32_t *addr, const int *write,
                                     uint32_t d0, uint32_t d1, unsigned *resp)
{
    uint32_t a = 0;
    for (unsigned i = 0; i < n && i < 4; i++) {
        a |= ((addr[i] & 0x7fu) | (write[i] ? 0x80u : 0u)) << (8 * i);
    }
    return (uint32_t)nj_host_env->access(NJ_HOST_DMI_SEQ, a, n,
                                         ((uint64_t)d1 << 32) | d0, resp);
}

static inline void nj_tb_dmi_post(uint32_t addr, uint32_t value, unsigned delay)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_DMI_POST, addr, delay, value, &resp);
}

static inline void nj_tb_dmi_post_on_ar(uint32_t ar_addr, uint32_t addr, uint32_t value,
                                        unsigned delay)
{
    unsigned resp = 0;
    nj_host_env->access(NJ_HOST_DMI_POST_AR, ar_addr, delay,
                        ((uint64_t)(addr & 0x7fu) << 32) | value, &resp);
}

static inline uint64_t nj_tb_ar_watch(unsigned which)
{
    unsigned resp = 0;
    return nj_host_env->access(NJ_HOST_AR_WATCH, which, 4, 0, &resp);
}

#endif
