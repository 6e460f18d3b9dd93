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

#endif
