/* frep_stagger_fields: FREP staggering changes operand fields only (cases from gen.py).
 *
 * For each case hart 0 loads all 32 FP registers from the case's table, sets t2 to the
 * case's count minus one, runs its frep.o and body, and stores all 32 registers into
 * got[case]. The stored register files are then compared with the generator's exact
 * references: a mismatch returns 1 + case * 32 + register (the host prints every
 * mismatching register from got[] as well). Every FP write is also compared with the
 * model in lock step. */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"
#include "cases.h"

reg_t got[NCASES][32] __attribute__((aligned(8)));

/* Caller-saved FP registers only (as frep_modes): the kernel's C code holds no FP value and
 * crt0 uses none after main; listing fs0-fs11 would make the compiler save them with fsd,
 * an illegal instruction at FLEN 32. */
#define FP_CLOBBERS                                                                       \
  "f0", "f1", "f2", "f3", "f4", "f5", "f6", "f7", "f10", "f11", "f12", "f13", "f14", "f15", \
      "f16", "f17", "f28", "f29", "f30", "f31"

#define RUN_CASE(i)                                                                     \
  __asm__ volatile(LOAD_ALL CASE_##i STORE_ALL "fence\n"                                \
                   :                                                                    \
                   : [in] "r"(case_init[i]), [out] "r"(got[i]), [n] "r"(case_reps[i]) \
                   : FP_CLOBBERS, "t2", "memory");

int main(uint32_t hart) {
  if (hart != 0) return 0;
  CASE_LIST(RUN_CASE)
  for (unsigned i = 0; i < NCASES; i++) {
    for (unsigned r = 0; r < 32; r++) {
      if (got[i][r] != case_exp[i][r]) return (int)(1 + i * 32 + r);
    }
  }
  return 0;
}
