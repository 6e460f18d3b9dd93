/* spscatter: d[idx[j]] = alpha * v[j] in index order through an indirect write stream.
 *
 * Hart 0 configures stream 0 as an affine read of v (1-D) and stream 1 as an indirect
 * write (scatter) over the 32 x 32 byte index matrix, walked in two dimensions (dimension 0
 * down a column, stride 32 bytes; dimension 1 across the columns, stride 1 byte), with
 * idx_cfg size 8, SHIFT log2 of the element size and data_base = d. Stream 2 (edge_main)
 * has no job: it is stream 1's partner and fetches the index words; at sensor_node the
 * partner is stream 0, which is busy, so the index words share stream 1's port. One
 * frep.o of K repetitions of fmul ft1, ft0, fa0 (alpha in fa0) pushes the products; the
 * later of two elements with the same index must win. The core sleeps until the FP
 * subsystem is idle, executes fence (write stream drained and acknowledged), disables the
 * streams and checks the status of both units (done, no error). The loop is measured by
 * mcycle from just before frep to after the fence (sps_loop_cycles) and by hart 0's
 * FPU-busy counter (sps_fpu_busy). Other harts return at once. */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"
#include "data.h"

#if NJ_FLEN == 64
#define ELEM_SHIFT 3
#define FMUL "fmul.d ft1, ft0, fa0\n"
#define FLOAD "fld fa0, 0(%[a])\n"
#else
#define ELEM_SHIFT 2
#define FMUL "fmul.s ft1, ft0, fa0\n"
#define FLOAD "flw fa0, 0(%[a])\n"
#endif

volatile uint32_t sps_loop_cycles = 0;
volatile uint32_t sps_fpu_busy = 0;
volatile uint32_t sps_status = 0;

int main(uint32_t hart) {
  if (hart != 0) return 0;
  nj_stream_1d(0, (uintptr_t)sps_v, SPS_K, sizeof(sps_v[0]), 0);
  nj_stream_indirect(1, NJ_IDX_CFG(NJ_IDX_SIZE_8, ELEM_SHIFT), (uintptr_t)sps_d);
  nj_scfgw(0, NJ_SCFG_ADDR(1, NJ_SCFG_REPEAT));
  nj_scfgw(SPS_ROWS - 1, NJ_SCFG_ADDR(1, NJ_SCFG_BOUND(0)));
  nj_scfgw(SPS_COLS, NJ_SCFG_ADDR(1, NJ_SCFG_STRIDE(0)));
  nj_scfgw(SPS_COLS - 1, NJ_SCFG_ADDR(1, NJ_SCFG_BOUND(1)));
  nj_scfgw(1, NJ_SCFG_ADDR(1, NJ_SCFG_STRIDE(1)));
  nj_scfgw((uint32_t)(uintptr_t)sps_idx, NJ_SCFG_ADDR(1, NJ_SCFG_WPTR(1)));
  nj_stream_affine(1);
  uint32_t reps = SPS_K - 1;
  uint32_t c0, c1, b0, b1;
  __asm__ volatile(FLOAD "fence\n" : : [a] "r"(&sps_alpha) : "fa0", "memory");
  b0 = nj_fpu_busy(0);
  __asm__ volatile(
      NJ_SSR_ENABLE_ASM
      "csrr %[c0], mcycle\n"
      NJ_FREP_O_ASM("%[n]", 1, 0, 1)
      FMUL
      NJ_WFI_FP_IDLE_TIMED_ASM("fa0")
      "fence\n"
      "csrr %[c1], mcycle\n"
      NJ_SSR_DISABLE_ASM
      : [c0] "=&r"(c0), [c1] "=&r"(c1)
      : [n] "r"(reps)
      : "t0", "t1", "ft0", "ft1", "fa0", "memory");
  b1 = nj_fpu_busy(0);
  sps_loop_cycles = c1 - c0;
  sps_fpu_busy = b1 - b0;
  sps_status = nj_scfgr(NJ_SCFG_ADDR(0, NJ_SCFG_STATUS)) |
               (nj_scfgr(NJ_SCFG_ADDR(1, NJ_SCFG_STATUS)) << 8);
  return (sps_status & 0x0909u) ? 1 : 0;
}
