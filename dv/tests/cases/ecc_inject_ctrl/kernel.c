/* ecc_inject_ctrl: the control semantics of the error-injection registers (TCDM chapter,
 * *Error injection*; registers chapter, TCDM error injection), hart 0 only. Each scratch
 * word is written by a 32-bit store (a merge: the injection takes its write) and read back.
 *  1-3   INJ_CTRL.disarm after arm: INJ_STATUS.armed 0, the next store to the bank takes no
 *        mask (two mask bits set, yet the word reads back clean, no count);
 *  4-6   INJ_BANK = Cfg.TcdmBanks (out of range): armed stays 1 across stores to every bank
 *        (never matches), nothing is counted; disarm clears it;
 *  7-10  INJ_CTRL = 3 (arm and disarm): arm wins; the mask is read at the write, not at the
 *        arm (armed with a zero mask, mask set to check bits 2 and 5 before the store): the
 *        word reads uncorrectable (ECC_UNCORR_COUNT 1, syndrome 0x24, nj_memerr VALID);
 * 11-13  one check-bit mask bit (INJ_CHECK bit 7): the data reads unchanged, ECC_CORR_COUNT
 *        1, no uncorrectable log entry added.
 * The model follows the registers (arm, disarm, bank match, mask at the write). */
#include <stdint.h>

#include "../../common/nj_fp_kernel.h"

#define CTRL(o) (*(volatile uint32_t *)(NJ_CTRL_BASE + (o)))

volatile uint64_t ic_buf[48] __attribute__((aligned(64)));

static int poll(uint32_t off, uint32_t mask, uint32_t want) {
  for (int i = 0; i < 400; i++) {
    if ((CTRL(off) & mask) == want) return 1;
  }
  return 0;
}

static void settle(void) {
  for (int i = 0; i < 8; i++) (void)CTRL(0x058);
}

static uint32_t bank_of(volatile void *p) {
  return ((((uint32_t)(uintptr_t)p) - NJ_CLUSTER_BASE) >> 3) % CTRL(0x014);
}

static void masks(uint32_t lo, uint32_t hi, uint32_t chk) {
  CTRL(0xa04) = lo;
  CTRL(0xa08) = hi;
  CTRL(0xa0c) = chk;
}

static uint32_t load32(volatile uint32_t *p) {
  uint32_t v;
  __asm__ volatile("lw %0, 0(%1)\nmv %0, %0\n" : "=r"(v) : "r"(p) : "memory");
  return v;
}

int main(uint32_t hart) {
  if (hart != 0) return 0;
  const uint32_t nb = CTRL(0x014);
  volatile uint32_t *w0 = (volatile uint32_t *)&ic_buf[0];
  volatile uint32_t *w1 = (volatile uint32_t *)&ic_buf[1];
  volatile uint32_t *w2 = (volatile uint32_t *)&ic_buf[2];
  uint32_t v;

  /* 1-3: disarm. */
  CTRL(0xa00) = bank_of(w0);
  masks(0x3u, 0, 0);
  CTRL(0xa10) = 1;
  if (!poll(0xa14, 1, 1)) return 1;
  CTRL(0xa10) = 2;
  if (!poll(0xa14, 1, 0)) return 2;
  w0[0] = 0x11111111u;
  if (load32(&w0[0]) != 0x11111111u) return 3;
  settle();
  if (CTRL(0x800) != 0 || CTRL(0x804) != 0) return 3;

  /* 4-6: bank out of range never matches. */
  CTRL(0xa00) = nb;
  CTRL(0xa10) = 1;
  if (!poll(0xa14, 1, 1)) return 4;
  for (uint32_t i = 0; i < nb && i < 48; i++) ((volatile uint32_t *)&ic_buf[i])[1] = i;
  for (uint32_t i = 0; i < nb && i < 48; i++) {
    if (load32(&((volatile uint32_t *)&ic_buf[i])[1]) != i) return 5;
  }
  settle();
  if ((CTRL(0xa14) & 1u) != 1u || CTRL(0x800) != 0 || CTRL(0x804) != 0) return 5;
  CTRL(0xa10) = 2;
  if (!poll(0xa14, 1, 0)) return 6;

  /* 7-10: arm wins over disarm; the mask is taken at the write. */
  CTRL(0xa00) = bank_of(w1);
  masks(0, 0, 0);
  CTRL(0xa10) = 3;
  if (!poll(0xa14, 1, 1)) return 7;
  masks(0, 0, 0x24u);
  (void)CTRL(0xa0c);
  w1[0] = 0x22222222u;
  if (!poll(0xa14, 1, 0)) return 8;
  (void)load32(&w1[0]);
  if (!poll(0x804, ~0u, 1)) return 9;
  settle();
  if ((CTRL(0x814) & 0xffu) != 0x24u) return 10;
  __asm__ volatile("csrrw %0, 0x7c3, zero" : "=r"(v)::"memory");
  if (v != 1u) return 10;

  /* 11-13: single check-bit error. */
  CTRL(0xa00) = bank_of(w2);
  masks(0, 0, 0x80u);
  CTRL(0xa10) = 1;
  if (!poll(0xa14, 1, 1)) return 11;
  w2[0] = 0x33333333u;
  if (!poll(0xa14, 1, 0)) return 11;
  if (load32(&w2[0]) != 0x33333333u) return 12;
  if (!poll(0x800, ~0u, 1)) return 13;
  settle();
  if (CTRL(0x800) != 1 || CTRL(0x804) != 1 || CTRL(0x808) != 1u) return 13;
  return 0;
}
